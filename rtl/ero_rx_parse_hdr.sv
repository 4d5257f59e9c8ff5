// Checks of one completed PDU header and the record bytes made from it.
module ero_rx_parse_hdr
  import ero_pkg::*;
  import ero_rx_parse_pkg::*;
(
    input  logic         [        8*HDR_MAX-1:0] i_bytes,
    input  logic                                 i_has_hdgst,
    input  logic                                 i_digest_ok,
    input  logic         [   8*DIGEST_BYTES-1:0] i_digest,
    input  rxp_cfg_t                             i_cfg,
    output rxp_hdr_res_t                         o_res,
    output logic         [8*RXP_REC_A_BYTES-1:0] o_rec
);

  localparam int unsigned PDA_CODES = 32;
  localparam int unsigned SUM_W = LEN_W + 1;

  typedef logic [PDA_CODES-1:0][7:0] pdo_table_t;

  // Data offset for each alignment code, rounded up from the header and its digest
  function automatic pdo_table_t aligned_offsets(int unsigned header_bytes);
    pdo_table_t table_value;
    for (int unsigned code = 0; code < PDA_CODES; code++) begin
      int unsigned unit;
      unit = 4 * (code + 1);
      table_value[code] = 8'(((header_bytes + unit - 1) / unit) * unit);
    end
    return table_value;
  endfunction

  localparam pdo_table_t PDO_DATA = aligned_offsets(HLEN_DATA);
  localparam pdo_table_t PDO_DATA_HDGST = aligned_offsets(HLEN_DATA + DIGEST_BYTES);
  localparam pdo_table_t PDO_CMD = aligned_offsets(HLEN_CMD);
  localparam pdo_table_t PDO_CMD_HDGST = aligned_offsets(HLEN_CMD + DIGEST_BYTES);

  function automatic logic [7:0] header_byte(logic [8*HDR_MAX-1:0] bytes, int unsigned index);
    return bytes[8*index+:8];
  endfunction

  // FIELDS
  logic [7:0] pdu_type;
  logic [7:0] flags;
  logic [7:0] hlen;
  logic [7:0] pdo;
  logic [LEN_W-1:0] plen;
  logic [LEN_W-1:0] datal;
  logic hdgstf;
  logic ddgstf;
  logic last_pdu;
  logic success;
  logic [7:0] hdgst_bytes;
  logic [7:0] ddgst_bytes;

  assign pdu_type = header_byte(i_bytes, CH_TYPE);
  assign flags = header_byte(i_bytes, CH_FLAGS);
  assign hlen = header_byte(i_bytes, CH_HLEN);
  assign pdo = header_byte(i_bytes, CH_PDO);
  assign plen = i_bytes[8*CH_PLEN+:LEN_W];
  assign datal = i_bytes[8*PSH_DATAL+:LEN_W];
  assign hdgstf = flags[FLAG_HDGSTF];
  assign ddgstf = flags[FLAG_DDGSTF];
  assign last_pdu = flags[FLAG_LAST_PDU];
  assign success = flags[FLAG_SUCCESS];
  assign hdgst_bytes = hdgstf ? 8'(DIGEST_BYTES) : 8'd0;
  assign ddgst_bytes = ddgstf ? 8'(DIGEST_BYTES) : 8'd0;

  // TYPE
  logic is_cmd;
  logic is_resp;
  logic is_h2c;
  logic is_c2h;
  logic is_r2t;
  logic is_data;
  logic is_raw;

  assign is_cmd  = pdu_type == PDU_CAPSULE_CMD;
  assign is_resp = pdu_type == PDU_CAPSULE_RESP;
  assign is_h2c  = pdu_type == PDU_H2C_DATA;
  assign is_c2h  = pdu_type == PDU_C2H_DATA;
  assign is_r2t  = pdu_type == PDU_R2T;
  assign is_data = is_h2c || is_c2h;
  assign is_raw  = !(is_cmd || is_resp || is_data || is_r2t);

  // LAYOUT ARITHMETIC
  logic [7:0] hlen_expected;
  logic [7:0] pdo_expected;
  logic [SUM_W-1:0] header_end;
  logic [SUM_W-1:0] data_plen;
  logic [SUM_W-1:0] data_start;
  logic [SUM_W-1:0] icd_bytes;
  logic cmd_has_data;
  logic has_data;

  assign hlen_expected = is_cmd ? 8'(HLEN_CMD) : 8'(HLEN_DATA);

  always_comb begin
    if (is_cmd) begin
      pdo_expected = hdgstf ? PDO_CMD_HDGST[i_cfg.rx_pda] : PDO_CMD[i_cfg.rx_pda];
    end else begin
      pdo_expected = hdgstf ? PDO_DATA_HDGST[i_cfg.rx_pda] : PDO_DATA[i_cfg.rx_pda];
    end
  end

  assign header_end = SUM_W'(hlen_expected) + SUM_W'(hdgst_bytes);
  assign data_start = SUM_W'(pdo) + SUM_W'(ddgst_bytes);
  assign data_plen = data_start + SUM_W'(datal);
  assign icd_bytes = SUM_W'(plen) - data_start;
  assign cmd_has_data = SUM_W'(plen) > header_end;
  assign has_data = is_data || (is_cmd && cmd_has_data);

  // CHECKS
  logic hdgst_ok;
  logic type_ok;
  logic hlen_ok;
  logic digest_flags_ok;
  logic pdo_ok;
  logic plen_ok;
  logic datal_ok;
  logic icd_ok;
  logic flag_rules_ok;

  // Raw types pass on with their digest as received
  assign hdgst_ok = is_raw || !i_has_hdgst || i_digest_ok;

  always_comb begin
    if (i_cfg.role == ROLE_INITIATOR) begin
      type_ok = is_raw || is_resp || is_c2h || is_r2t;
    end else begin
      type_ok = is_raw || is_cmd || is_h2c;
    end
  end

  assign hlen_ok = is_raw || hlen == hlen_expected;

  always_comb begin
    digest_flags_ok = hdgstf == i_cfg.hdgst;
    if (has_data) begin
      digest_flags_ok = digest_flags_ok && ddgstf == i_cfg.ddgst;
    end else begin
      digest_flags_ok = digest_flags_ok && !ddgstf;
    end
    digest_flags_ok = digest_flags_ok || is_raw;
  end

  assign pdo_ok = is_raw || (has_data ? pdo == pdo_expected : pdo == 8'd0);

  always_comb begin
    if (is_data) begin
      plen_ok = SUM_W'(plen) == data_plen;
    end else if (is_cmd && cmd_has_data) begin
      plen_ok = SUM_W'(plen) > data_start;
    end else begin
      plen_ok = SUM_W'(plen) == header_end;
    end
    plen_ok = plen_ok || is_raw;
  end

  assign datal_ok = !is_data || (datal != '0 && (!is_h2c || datal <= LEN_W'(i_cfg.maxh2c)));
  assign icd_ok = !(is_cmd && cmd_has_data) || icd_bytes <= SUM_W'(i_cfg.icd_size);
  assign flag_rules_ok = is_raw || ((!success || (is_c2h && last_pdu)) && (!last_pdu || is_data));

  // The digest is checked first because a header that fails it cannot be trusted for the rest.
  always_comb begin
    o_res.fault = 1'b1;
    o_res.code  = ERR_NONE;
    if (!hdgst_ok) begin
      o_res.code = ERR_HDGST;
    end else if (!type_ok) begin
      o_res.code = ERR_HDR_TYPE;
    end else if (!hlen_ok) begin
      o_res.code = ERR_HDR_HLEN;
    end else if (!digest_flags_ok) begin
      o_res.code = ERR_HDR_FLAGS;
    end else if (!pdo_ok) begin
      o_res.code = ERR_HDR_PDO;
    end else if (!plen_ok) begin
      o_res.code = ERR_HDR_PLEN;
    end else if (!datal_ok) begin
      o_res.code = ERR_HDR_DATAL;
    end else if (!icd_ok) begin
      o_res.code = ERR_HDR_ICD;
    end else if (!flag_rules_ok) begin
      o_res.code = ERR_HDR_FLAGS;
    end else begin
      o_res.fault = 1'b0;
    end
  end

  // RESULT
  always_comb begin
    o_res.tag = '0;
    if (is_cmd || is_h2c) begin
      o_res.tag = i_bytes[8*PSH_TTAG+:TAG_W];
    end else if (is_c2h || is_r2t) begin
      o_res.tag = i_bytes[8*PSH_CCCID+:TAG_W];
    end else if (is_resp) begin
      o_res.tag = i_bytes[8*(HLEN_CH+12)+:TAG_W];  // CID of the CQE
    end
  end

  always_comb begin
    o_res.list  = LIST_CTL;
    o_res.stamp = is_resp;
    if (is_data) begin
      o_res.kind = RXP_DATA;
      o_res.list = LIST_DATA;
      o_res.rec_len = 8'(REC_DATA_BYTES);
    end else if (is_cmd) begin
      o_res.kind = cmd_has_data ? RXP_SQE : RXP_DONE;
      o_res.rec_len = 8'(REC_SQE_BYTES);
    end else if (is_resp || is_r2t) begin
      o_res.kind = RXP_DONE;
      o_res.rec_len = 8'(REC_CQE_BYTES);
    end else begin
      o_res.kind = RXP_RAW;
      o_res.rec_len = hlen + (i_has_hdgst ? 8'(DIGEST_BYTES) : 8'd0);
    end
  end

  // RECORD BYTES
  logic [7:0] data_flags;
  logic [8:0] digest_index;

  always_comb begin
    data_flags = '0;
    data_flags[RF_LAST_PDU] = last_pdu;
    data_flags[RF_SUCCESS] = success;
    data_flags[RF_TRAILER] = ddgstf;
    data_flags[RF_C2H] = is_c2h;
  end

  always_comb begin
    o_rec = '0;
    digest_index = '0;
    if (is_data) begin
      o_rec[0+:8]   = REC_DATA;
      o_rec[8+:8]   = data_flags;
      o_rec[16+:32] = i_bytes[8*PSH_CCCID+:32];  // CCCID and TTAG
      o_rec[64+:64] = i_bytes[8*PSH_DATAO+:64];  // DATAO and DATAL
    end else if (is_cmd) begin
      o_rec[0+:8] = REC_SQE;
      o_rec[8+RF_TRAILER] = ddgstf && cmd_has_data;
      o_rec[16+:16] = cmd_has_data ? icd_bytes[15:0] : 16'd0;
      o_rec[8*REC_HDR_BYTES+:8*(HLEN_CMD-HLEN_CH)] = i_bytes[8*HLEN_CH+:8*(HLEN_CMD-HLEN_CH)];
    end else if (is_resp || is_r2t) begin
      o_rec[0+:8] = is_resp ? REC_CQE : REC_R2T;
      o_rec[8*REC_HDR_BYTES+:8*(HLEN_RESP-HLEN_CH)] = i_bytes[8*HLEN_CH+:8*(HLEN_RESP-HLEN_CH)];
    end else begin
      o_rec[0+:8]  = REC_RAW;
      o_rec[8+:8]  = pdu_type;
      o_rec[16+:8] = flags;
      o_rec[24+:8] = hlen;
      for (int unsigned index = REC_HDR_BYTES; index < RXP_REC_A_BYTES; index++) begin
        digest_index = 9'(index) - 9'(hlen);
        if (9'(index) < 9'(hlen)) begin
          o_rec[8*index+:8] = i_bytes[8*(index%HDR_MAX)+:8];
        end else if (digest_index < 9'(DIGEST_BYTES)) begin
          o_rec[8*index+:8] = i_digest[8*digest_index[1:0]+:8];
        end
      end
    end
  end

endmodule
