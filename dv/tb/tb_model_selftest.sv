module tb_model_selftest;
  import ero_pkg::*;
  import ero_model_pkg::*;
  import ero_bfm_pkg::*;

  localparam int USER_WIDTH = $bits(rx_user_t);
  localparam int CREDIT_WIDTH = $bits(credit_t);
  localparam int CONNS = 8;
  localparam int PDUS_PER_CONN = 12;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  ero_stream_if #(
      .USER_WIDTH(USER_WIDTH)
  ) segment_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ero_flow_if #(
      .WIDTH(CREDIT_WIDTH)
  ) credit_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ero_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ero_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // REGISTER FILE BEHIND AXI4-LITE
  logic [31:0] registers          [16];
  logic        write_address_seen;
  logic        write_data_seen;
  logic [15:0] write_address;
  logic [31:0] write_data;
  logic [ 3:0] write_strobe;
  logic [15:0] ready_pattern;

  always @(posedge clk) begin
    if (!rst_n) begin
      axil.awready <= 1'b0;
      axil.wready <= 1'b0;
      axil.bvalid <= 1'b0;
      axil.arready <= 1'b0;
      axil.rvalid <= 1'b0;
      write_address_seen <= 1'b0;
      write_data_seen <= 1'b0;
      ready_pattern <= 16'hACE1;
    end else begin
      ready_pattern <= {
        ready_pattern[14:0],
        ready_pattern[15] ^ ready_pattern[13] ^ ready_pattern[12] ^ ready_pattern[10]
      };
      axil.awready <= !write_address_seen && !axil.awready && ready_pattern[0];
      axil.wready <= !write_data_seen && !axil.wready && ready_pattern[3];
      if (axil.awvalid && axil.awready) begin
        write_address_seen <= 1'b1;
        write_address <= axil.awaddr;
        axil.awready <= 1'b0;
      end
      if (axil.wvalid && axil.wready) begin
        write_data_seen <= 1'b1;
        write_data <= axil.wdata;
        write_strobe <= axil.wstrb;
        axil.wready <= 1'b0;
      end
      if (write_address_seen && write_data_seen && !axil.bvalid) begin
        for (int i = 0; i < 4; i++)
        if (write_strobe[i]) registers[write_address[5:2]][8*i+:8] <= write_data[8*i+:8];
        axil.bvalid <= 1'b1;
        axil.bresp  <= (write_address >= 16'h40) ? 2'b10 : 2'b00;
      end
      if (axil.bvalid && axil.bready) begin
        axil.bvalid <= 1'b0;
        write_address_seen <= 1'b0;
        write_data_seen <= 1'b0;
      end
      axil.arready <= !axil.rvalid && !axil.arready && ready_pattern[7];
      if (axil.arvalid && axil.arready) begin
        axil.arready <= 1'b0;
        axil.rvalid  <= 1'b1;
        axil.rdata   <= registers[axil.araddr[5:2]];
        axil.rresp   <= (axil.araddr >= 16'h40) ? 2'b10 : 2'b00;
      end
      if (axil.rvalid && axil.rready) axil.rvalid <= 1'b0;
    end
  end

  // Test steps run between the edges, so the order of processes at an edge
  // cannot change what they see
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // RESULTS
  int unsigned failures;
  int unsigned checks;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("selftest: %s", what);
    end
  endfunction

  // CRC32C
  function automatic void test_crc(ero_random rng);
    string report;
    int unsigned bad = ero_crc32c::self_test(rng, report);
    check(bad == 0, {"crc32c", report});
  endfunction

  // PDU ENCODING
  function automatic ero_pdu random_pdu(ero_random rng, byte unsigned pdu_type,
                                        int unsigned data_max);
    ero_pdu pdu = new(pdu_type);
    pdu.header_digest = rng.chance(50);
    pdu.data_digest = rng.chance(50);
    pdu.alignment = 4 << rng.range(0, 5);
    pdu.cccid = 16'(rng.next32());
    pdu.ttag = 16'(rng.next32());
    pdu.offset = rng.next32();
    pdu.length = rng.next32();
    foreach (pdu.sqe[i]) pdu.sqe[i] = rng.next_byte();
    foreach (pdu.cqe[i]) pdu.cqe[i] = rng.next_byte();
    pdu.pfv = 16'(rng.next32());
    pdu.pda = 8'(rng.range(0, 31));
    pdu.digest_options = 8'(rng.range(0, 3));
    pdu.max_value = rng.next32();
    pdu.fes = 16'(rng.range(1, 6));
    pdu.fei = rng.next32();
    case (pdu_type)
      PDU_CAPSULE_CMD: if (rng.chance(50)) rng.fill(pdu.data, 32'(rng.range(1, data_max)));
      PDU_H2C_DATA: begin
        pdu.last_pdu = rng.chance(50);
        rng.fill(pdu.data, 32'(rng.range(1, data_max)));
      end
      PDU_C2H_DATA: begin
        pdu.last_pdu = rng.chance(50);
        pdu.success  = pdu.last_pdu && rng.chance(50);
        rng.fill(pdu.data, 32'(rng.range(1, data_max)));
      end
      PDU_H2C_TERM_REQ, PDU_C2H_TERM_REQ: rng.fill(pdu.data, 32'(rng.range(0, 128)));
      PDU_IC_REQ, PDU_IC_RESP, PDU_CAPSULE_RESP, PDU_R2T: ;
      default: begin
        rng.fill(pdu.raw_header, 32'(rng.range(0, 40)));
        rng.fill(pdu.data, 32'(rng.range(0, 100)));
      end
    endcase
    return pdu;
  endfunction

  function automatic byte unsigned random_type(ero_random rng);
    byte unsigned types[] = '{
        PDU_IC_REQ,
        PDU_IC_RESP,
        PDU_H2C_TERM_REQ,
        PDU_C2H_TERM_REQ,
        PDU_CAPSULE_CMD,
        PDU_CAPSULE_RESP,
        PDU_H2C_DATA,
        PDU_C2H_DATA,
        PDU_R2T
    };
    return types[rng.range(0, types.size()-1)];
  endfunction

  function automatic ero_pdu_status_e decode_one(const ref byte unsigned bytes[$],
                                                 output ero_pdu pdu, output int unsigned consumed);
    return ero_pdu_decoder::decode(bytes, 0, pdu, consumed);
  endfunction

  // Field offsets written out by hand, apart from the encoder
  function automatic void test_pdu_layout(ero_random rng);
    ero_pdu pdu = new(PDU_H2C_DATA);
    byte unsigned bytes[$];
    bit [31:0] digest;

    pdu.header_digest = 1'b1;
    pdu.data_digest = 1'b1;
    pdu.alignment = 32;
    pdu.cccid = 16'h1234;
    pdu.ttag = 16'hA0B1;
    pdu.offset = 32'h0001_0200;
    pdu.last_pdu = 1'b1;
    rng.fill(pdu.data, 100);
    pdu.encode(bytes);
    check(bytes.size() == 32 + 100 + 4, $sformatf("H2CData size %0d", bytes.size()));
    check(bytes[0] == 8'h06 && bytes[1] == 8'h07 && bytes[2] == 8'd24 && bytes[3] == 8'd32,
          $sformatf("H2CData common header %p", bytes[0:3]));
    check({bytes[7], bytes[6], bytes[5], bytes[4]} == 32'd136, "H2CData PLEN");
    check(bytes[8] == 8'h34 && bytes[9] == 8'h12 && bytes[10] == 8'hB1 && bytes[11] == 8'hA0,
          "H2CData CCCID and TTAG");
    check(bytes[12] == 8'h00 && bytes[13] == 8'h02 && bytes[14] == 8'h01 && bytes[15] == 8'h00,
          "H2CData DATAO");
    check(bytes[16] == 8'd100 && bytes[17] == 0 && bytes[18] == 0 && bytes[19] == 0,
          "H2CData DATAL");
    digest = ero_crc32c::compute_bitwise(bytes, 0, 24);
    check({bytes[27], bytes[26], bytes[25], bytes[24]} == digest, "H2CData header digest");
    check(bytes[28] == 0 && bytes[31] == 0, "H2CData pad");
    check(bytes[32] == pdu.data[0] && bytes[131] == pdu.data[99], "H2CData data placement");
    digest = ero_crc32c::compute_bitwise(bytes, 32, 100);
    check({bytes[135], bytes[134], bytes[133], bytes[132]} == digest, "H2CData data digest");

    // CapsuleCmd without data: no data digest flag, PDO zero
    pdu = new(PDU_CAPSULE_CMD);
    pdu.header_digest = 1'b1;
    pdu.data_digest = 1'b1;
    pdu.set_command_id(16'hBEEF);
    bytes.delete();
    pdu.encode(bytes);
    check(bytes.size() == 76 && bytes[1] == HDGSTF_MASK && bytes[2] == 72 && bytes[3] == 0,
          "CapsuleCmd without data layout");
    check(bytes[10] == 8'hEF && bytes[11] == 8'hBE, "CapsuleCmd CID inside the SQE");

    // CapsuleResp: CQE at byte 8, its CID at CQE bytes 12 and 13
    pdu = new(PDU_CAPSULE_RESP);
    pdu.set_command_id(16'h0A0B);
    bytes.delete();
    pdu.encode(bytes);
    check(bytes.size() == 24 && bytes[2] == 24 && bytes[20] == 8'h0B && bytes[21] == 8'h0A,
          "CapsuleResp layout");

    // R2T offset and length
    pdu = new(PDU_R2T);
    pdu.offset = 32'h11223344;
    pdu.length = 32'h00004000;
    bytes.delete();
    pdu.encode(bytes);
    check(bytes[0] == 8'h09 && bytes[12] == 8'h44 && bytes[15] == 8'h11 && bytes[17] == 8'h40,
          "R2T layout");

    // ICReq: 128-byte header, PFV, HPDA, DGST and MAXR2T
    pdu = new(PDU_IC_REQ);
    pdu.pda = 8'd3;
    pdu.digest_options = 8'd3;
    pdu.max_value = 32'd7;
    bytes.delete();
    pdu.encode(bytes);
    check(
        bytes.size() == 128 && {bytes[7], bytes[6], bytes[5], bytes[4]} == 128 && bytes[10] == 3
          && bytes[11] == 3 && bytes[12] == 7,
        "ICReq layout");
  endfunction

  function automatic void test_pdu_round_trip(ero_random rng);
    for (int trial = 0; trial < 400; trial++) begin
      ero_pdu sent = random_pdu(rng, random_type(rng), 600);
      ero_pdu got;
      byte unsigned bytes[$];
      int unsigned consumed;
      ero_pdu_status_e status;
      string difference;

      sent.encode(bytes);
      status = decode_one(bytes, got, consumed);
      difference = sent.diff(got);
      check(status == DECODE_OK && consumed == bytes.size() && difference == "", $sformatf(
            "round trip %s: %s %s", sent.describe(), status.name(), difference));

      // Every proper prefix is incomplete
      bytes  = bytes[0:32'(rng.range(0, bytes.size()-2))];
      status = decode_one(bytes, got, consumed);
      check(status == DECODE_INCOMPLETE, $sformatf(
            "truncated %s decoded as %s", sent.describe(), status.name()));
    end
  endfunction

  function automatic void expect_status(ero_pdu pdu, ero_pdu_status_e expected, string what);
    byte unsigned bytes[$];
    ero_pdu got;
    int unsigned consumed;
    ero_pdu_status_e status;
    pdu.encode(bytes);
    status = decode_one(bytes, got, consumed);
    check(status == expected, $sformatf("%s: %s, expected %s", what, status.name(), expected.name()
          ));
  endfunction

  function automatic void test_pdu_malformed(ero_random rng);
    ero_pdu pdu;

    pdu = random_pdu(rng, PDU_CAPSULE_RESP, 0);
    pdu.header_digest = 1'b1;
    pdu.corrupt_header_digest = 1'b1;
    expect_status(pdu, DECODE_HEADER_DIGEST_ERROR, "header digest");

    pdu = random_pdu(rng, PDU_C2H_DATA, 300);
    pdu.data_digest = 1'b1;
    pdu.corrupt_data_digest = 1'b1;
    expect_status(pdu, DECODE_DATA_DIGEST_ERROR, "data digest");

    pdu = random_pdu(rng, PDU_H2C_DATA, 300);
    pdu.hlen_override = 28;
    expect_status(pdu, DECODE_BAD_HLEN, "HLEN");

    pdu = random_pdu(rng, PDU_R2T, 0);
    pdu.flags_toggle = LAST_PDU_MASK;
    expect_status(pdu, DECODE_BAD_FLAGS, "LAST_PDU on R2T");

    pdu = random_pdu(rng, PDU_C2H_DATA, 300);
    pdu.last_pdu = 1'b0;
    pdu.success = 1'b1;
    expect_status(pdu, DECODE_BAD_FLAGS, "SUCCESS without LAST_PDU");

    pdu = random_pdu(rng, PDU_H2C_DATA, 300);
    pdu.header_digest = 1'b1;
    pdu.pdo_override = 24;
    expect_status(pdu, DECODE_BAD_PDO, "PDO inside the header digest");

    pdu = random_pdu(rng, PDU_CAPSULE_RESP, 0);
    pdu.plen_override = 40;
    expect_status(pdu, DECODE_BAD_PLEN, "PLEN of a CapsuleResp");

    pdu = random_pdu(rng, PDU_C2H_DATA, 300);
    pdu.datal_override = longint'(pdu.data.size()) + 1;
    expect_status(pdu, DECODE_BAD_DATAL, "DATAL against PLEN");

    pdu = new(8'h0C);
    rng.fill(pdu.raw_header, 8);
    rng.fill(pdu.data, 20);
    expect_status(pdu, DECODE_UNKNOWN_TYPE, "unknown type");
  endfunction

  // RECEIVE MODEL
  // Directed traffic whose outcome is worked out by hand
  function automatic ero_pdu c2h_data(ero_random rng, bit [15:0] cccid, int unsigned offset,
                                      int unsigned length, bit last);
    ero_pdu pdu = new(PDU_C2H_DATA);
    pdu.header_digest = 1'b1;
    pdu.data_digest = 1'b1;
    pdu.alignment = 8;
    pdu.cccid = cccid;
    pdu.offset = offset;
    pdu.last_pdu = last;
    pdu.success = last;
    rng.fill(pdu.data, length);
    return pdu;
  endfunction

  function automatic void test_rx_model(ero_random rng);
    ero_rx_model model = new();
    ero_scoreboard board = new(model);
    ero_scoreboard ends = new(model);
    ero_credit_checker credit = new();
    ero_conn_mode mode = new();
    ero_work_request read = new(WR_CAPSULE_CMD);
    ero_work_request other = new(WR_CAPSULE_CMD);
    ero_pdu first = c2h_data(rng, 16'h1005, 0, 1500, 1'b0);
    ero_pdu second = c2h_data(rng, 16'h1005, 1500, 1500, 1'b1);
    ero_pdu bad = c2h_data(rng, 16'h2006, 0, 100, 1'b1);
    ero_pdu r2t = new(PDU_R2T);
    ero_pdu response = new(PDU_CAPSULE_RESP);
    ero_pdu late_response = new(PDU_CAPSULE_RESP);
    ero_pdu request = new(PDU_IC_REQ);
    ero_pdu foreign = c2h_data(rng, 16'h3007, 0, 64, 1'b0);
    ero_rx_connection_model state;
    ero_axi_write_record record;
    byte unsigned bytes[$];
    longint unsigned base_a = 64'h1_0000_0100;
    longint unsigned base_b = 64'h2_0000_0000;
    bit all_match = 1'b1;
    bit early;
    bit late;

    mode.role   = ROLE_INITIATOR;
    mode.hdgst  = 1'b1;
    mode.ddgst  = 1'b1;
    mode.rx_pda = 5'd1;
    model.enable(3, mode);
    model.enable(4, mode);

    read.conn = 3;
    read.context_setup = 1'b1;
    read.cccid = 16'h1005;
    read.data_len = 3000;
    read.add_inline_extent(base_a, 1000);
    read.add_inline_extent(base_b, 2000);
    model.setup_context(read);
    other.conn = 3;
    other.context_setup = 1'b1;
    other.cccid = 16'h2006;
    other.data_len = 100;
    other.add_inline_extent(64'h3_0000_0000, 100);
    model.setup_context(other);
    other.conn  = 4;
    other.cccid = 16'h3007;
    other.inline_extents.delete();
    other.add_inline_extent(64'h4_0000_0000, 64);
    model.setup_context(other);

    // Good read, R2T, response without data, raw PDU, then a read with a bad digest
    r2t.header_digest = 1'b1;
    r2t.cccid = 16'h0042;
    r2t.ttag = 16'h0777;
    r2t.offset = 32'd0;
    r2t.length = 32'd8192;
    response.header_digest = 1'b1;
    response.set_command_id(16'h0099);
    bad.corrupt_data_digest = 1'b1;
    bad.success = 1'b0;
    late_response.header_digest = 1'b1;
    late_response.set_command_id(16'h2006);
    first.encode(bytes);
    second.encode(bytes);
    r2t.encode(bytes);
    response.encode(bytes);
    request.encode(bytes);
    bad.encode(bytes);
    late_response.encode(bytes);
    model.receive(3, bytes, 100);

    state = model.connection(3);
    check(!state.faulted && model.faults.size() == 0, "rx model: connection 3 faulted");
    check(
        state.records.size() == 2 && state.records[0].rtype == CAP_R2T
          && state.records[1].rtype == CAP_CQE && state.records[1].status == 0,
        "rx model: R2T and CQE records");
    check(
        state.records.size() == 2 && state.records[0].bytes.size() == 16
          && state.records[0].bytes[0] == 8'h42 && state.records[0].bytes[3] == 8'h07
          && state.records[0].bytes[9] == 8'h20,
        "rx model: R2T record bytes");
    check(
        state.completions.size() == 2 && state.completions[0].rtype == CAP_C2H_DONE
          && state.completions[0].status == 0 && state.completions[1].rtype == CAP_CQE
          && state.completions[1].status[CS_FAILED],
        "rx model: completions and their status");
    check(
        state.raw_records.size() == 1 && state.raw_records[0].bytes.size() == 128
          && state.raw_records[0].bytes[0] == REC_RAW && state.raw_records[0].bytes[3] == 128,
        "rx model: raw record");
    check(model.errors.size() == 1 && model.errors[0].code == ERR_DDGST, "rx model: error log");
    for (int i = 0; i < 3000; i++) begin
      longint unsigned address = (i < 1000) ? base_a + 64'(i) : base_b + 64'(i - 1000);
      byte unsigned value = (i < 1500) ? first.data[i] : second.data[i-1500];
      if (!model.expect_value.exists(
              address
          ) || model.expect_value[address] != value || model.expect_optional[address])
        all_match = 1'b0;
    end
    check(all_match, "rx model: placement across two extents");
    check(model.expect_optional[64'h3_0000_0000] && model.burst_end_allowed.exists(base_a + 1000
          ) && model.burst_end_allowed.exists(base_b + 500) && model.burst_end_allowed.exists(
          base_b + 2000), "rx model: optional bytes and burst ends");

    // A stale generation faults the connection and drops the data
    bytes.delete();
    foreign.cccid = 16'h0007;
    foreign.encode(bytes);
    model.receive(4, bytes, 200);
    check(model.faults.size() == 1 && model.faults[0].conn == 4 && model.faults[0].allows(
          ERR_TAG_FOREIGN) && model.connection(4).faulted && !model.expect_value.exists(
          64'h4_0000_0000), $sformatf(
          "rx model: stale generation fault (%0d faults%s)",
          model.faults.size(),
          model.faults.size() != 0 ? {", ", model.faults[0].describe()} : ""
          ));

    // Scoreboard: the right bytes pass, a wrong byte and a stray byte do not
    board.report_errors = 1'b0;
    record = new();
    record.id = 1;
    for (int i = 0; i < 1000; i++) begin
      record.byte_address.push_back(base_a + 64'(i));
      record.byte_value.push_back(first.data[i]);
    end
    board.axi_write(record);
    check(board.errors == 0, "scoreboard: correct write flagged");
    record = new();
    record.id = 1;
    for (int i = 1936; i < 2000; i++) begin
      record.byte_address.push_back(base_b + 64'(i));
      record.byte_value.push_back(second.data[i+1000-1500] ^ ((i == 1950) ? 8'h01 : 8'h00));
    end
    board.axi_write(record);
    check(board.errors == 1, $sformatf("scoreboard: wrong byte not flagged (%0d)", board.errors));
    record = new();
    record.id = 2;
    record.byte_address.push_back(64'h7_0000_0000);
    record.byte_value.push_back(8'h00);
    board.axi_write(record);
    check(board.errors == 2, $sformatf("scoreboard: stray write not flagged (%0d)", board.errors));

    // Burst ends inside a 64-byte block: the data of the first PDU starts at stream offset 32
    ends.report_errors = 1'b0;
    ends.write_cap = 32;
    ends.credit = credit;
    credit.enable(3, 4096, 0);
    credit.grant(3, 532, 10);
    credit.received(3, 532, 1'b0, 20);
    credit.grant(3, 3564, 30);
    credit.received(3, 1000, 1'b0, 40);
    ends.axi_write(first_bytes(first, base_a, 0, 500));
    check(ends.errors == 0, $sformatf(
          "scoreboard: end at the last granted byte with all credit arrived flagged (%0d)",
          ends.errors
          ));
    ends.axi_write(first_bytes(first, base_a, 500, 600));
    check(ends.errors == 1, $sformatf(
          "scoreboard: end inside a block with credit outstanding not flagged (%0d)", ends.errors));
    ends.axi_write(first_bytes(first, base_a, 600, 620));
    check(ends.errors == 2, $sformatf(
          "scoreboard: end inside the block it started in not flagged (%0d)", ends.errors));
    ends.axi_write(first_bytes(first, base_a, 620, 1000));
    check(ends.errors == 2, $sformatf("scoreboard: end at an extent end flagged (%0d)", ends.errors
          ));

    // A grant that leaves before the bytes of the one ahead of it have all arrived moves the last
    // granted byte past them, so their end never counts as one
    credit.enable(5, 512, 0);
    credit.grant(5, 512, 10);
    credit.received(5, 256, 1'b0, 20);
    credit.grant(5, 64, 30);
    credit.received(5, 256, 1'b0, 40);
    credit.received(5, 64, 1'b0, 50);
    early = credit.drained(5, 512);
    late  = credit.drained(5, 576);
    check(!early && late, $sformatf(
          "credit: all-arrived points %0d at 512 and %0d at 576, expected 0 and 1", early, late));
  endfunction

  // Data bytes from..to-1 of one PDU placed from base as one write
  function automatic ero_axi_write_record first_bytes(ero_pdu pdu, longint unsigned base,
                                                      int unsigned from, int unsigned to);
    ero_axi_write_record record = new();
    record.id = 1;
    for (int unsigned i = from; i < to; i++) begin
      record.byte_address.push_back(base + 64'(i));
      record.byte_value.push_back(pdu.data[i]);
    end
    return record;
  endfunction

  // CREDIT LIVES
  // Grants of a connection across a close, its disable and a new enable
  function automatic void test_credit_lives();
    ero_credit_checker credit = new();
    ero_credit_connection closed;
    credit.report_errors = 1'b0;

    // The grant offered before the close leaves late and belongs to the closed life
    credit.enable(1, 1024, 0);
    credit.enable_committed(1, 5);
    credit.received(1, 0, 1'b1, 100);
    credit.grant(1, 960, 900, 50);
    closed = credit.connection(1);
    check(credit.errors == 0 && closed.kept_bytes == 960, $sformatf(
          "credit: kept grant flagged (%0d errors, %0d kept)", credit.errors, closed.kept_bytes));
    credit.grant(1, 64, 950, 920);
    check(credit.errors == 1, $sformatf(
          "credit: grant offered after the close not flagged (%0d)", credit.errors));
    credit.disable_connection(1, 1000);
    check(credit.errors == 1, $sformatf(
          "credit: grants before the disable's response flagged (%0d)", credit.errors));

    // A grant at or after the response to the disable
    credit.enable(2, 2048, 0);
    credit.grant(2, 1024, 300);
    credit.disable_connection(2, 300);
    check(credit.errors == 2, $sformatf(
          "credit: grant at the disable's response not flagged (%0d)", credit.errors));
    credit.grant(2, 64, 400);
    check(credit.errors == 3, $sformatf(
          "credit: grant while disabled not flagged (%0d)", credit.errors));

    // The new life: nothing before its commit, and never over G + K
    credit.enable(2, 128, 0);
    credit.grant(2, 128, 450);
    credit.enable_committed(2, 460);
    check(credit.errors == 4, $sformatf(
          "credit: grant before the enable's commit not flagged (%0d)", credit.errors));
    credit.enable(3, 128, 0);
    credit.enable_committed(3, 500);
    credit.grant(3, 128, 520);
    check(credit.errors == 4, $sformatf("credit: grant of G flagged (%0d)", credit.errors));
    credit.grant(3, 1024, 530);
    check(credit.errors == 6, $sformatf(
          "credit: grant over G before any byte and over G + K not flagged (%0d)", credit.errors));
  endfunction

  // TRANSMIT MODEL AND CAP PACKING
  function automatic void test_tx_model(ero_random rng);
    ero_rx_model rx = new();
    ero_host_memory host = new();
    ero_tx_model model = new(rx, host);
    ero_conn_mode mode = new();
    ero_work_request request = new(WR_H2C_DATA);
    ero_tx_connection_model state;
    byte unsigned payload[$];
    byte unsigned bytes[$];
    ero_pdu decoded[$];
    ero_pdu_status_e status;

    mode.role   = ROLE_INITIATOR;
    mode.hdgst  = 1'b1;
    mode.ddgst  = 1'b1;
    mode.tx_pda = 5'd3;
    mode.maxh2c = 4096;
    rx.enable(2, mode);
    rng.fill(payload, 10000);
    host.write(64'h5000_0010, payload);
    request.conn = 2;
    request.cccid = 16'h0011;
    request.ttag = 16'h0222;
    request.data_off = 32'd8192;
    request.data_len = 10000;
    request.pay_addr = 64'h5000_0010;
    request.last = 1'b1;
    request.notify = 1'b1;
    request.cookie = 64'hC0FFEE;
    void'(model.submit(request));
    state = model.connection(2);
    check(
        state.pdus.size() == 3 && state.pdus[0].data.size() == 4096 && state.pdus[2].data.size() == 1808
          && state.pdus[1].offset == 8192 + 4096 && !state.pdus[1].last_pdu && state.pdus[2].last_pdu
          && state.pdus[2].data[1807] == payload[9999],
        "tx model: H2CData split at the maximum size");

    // The expected PDUs, encoded and decoded, pass the model's own check
    foreach (state.pdus[i]) state.pdus[i].encode(bytes);
    status = ero_pdu_decoder::decode_stream(bytes, decoded);
    check(status == DECODE_INCOMPLETE && decoded.size() == 3 && decoded[0].pdo == 32,
          "tx model: decode of the expected stream");
    foreach (decoded[i]) model.transmitted(2, decoded[i]);
    check(model.errors == 0 && state.pdus.size() == 0, "tx model: transmitted PDUs matched");
  endfunction

  function automatic void test_cap_assembler(ero_random rng);
    ero_cap_assembler assembler = new();
    ero_cap_record done[$];
    ero_beat beat = new();
    cap_user_t user;
    byte unsigned sqe[$];

    // Two short records in one beat
    user = '0;
    user.rec0 = '{
        valid: 1'b1,
        conn: 10'd5,
        rtype: CAP_CQE,
        status: 4'd1,
        first: 1'b1,
        last: 1'b1
    };
    user.rec1 = '{
        valid: 1'b1,
        conn: 10'd6,
        rtype: CAP_C2H_DONE,
        status: 4'd0,
        first: 1'b1,
        last: 1'b1
    };
    for (int lane = 0; lane < 16; lane++) beat.data[8*lane+:8] = 8'(lane);
    beat.data[8*32+:16] = 16'hBEEF;
    beat.keep = {30'd0, 2'b11, 16'd0, 16'hFFFF};
    beat.last = 1'b1;
    beat.user[$bits(cap_user_t)-1:0] = user;
    assembler.add(beat, 10, done);
    check(
        done.size() == 2 && done[0].rtype == CAP_CQE && done[0].conn == 5 && done[0].status == 1
          && done[0].bytes.size() == 16 && done[0].bytes[15] == 15 && done[1].conn == 6
          && done[1].bytes.size() == 2 && done[1].bytes[0] == 8'hEF,
        "cap: two short records");

    // A 100-byte SQE record in two fragments of one and one beats
    rng.fill(sqe, 100);
    done.delete();
    for (int fragment = 0; fragment < 2; fragment++) begin
      beat = new();
      user = '0;
      user.rec0 = '{
          valid: 1'b1,
          conn: 10'd7,
          rtype: CAP_SQE,
          status: 4'(fragment * 2),
          first: fragment == 0,
          last: fragment == 1
      };
      for (int lane = 0; lane < 64 && fragment * 64 + lane < 100; lane++) begin
        beat.data[8*lane+:8] = sqe[fragment*64+lane];
        beat.keep[lane] = 1'b1;
      end
      beat.last = 1'b1;
      beat.user[$bits(cap_user_t)-1:0] = user;
      assembler.add(beat, 64'(20 + fragment), done);
    end
    check(
        done.size() == 1 && done[0].rtype == CAP_SQE && done[0].bytes == sqe && done[0].status == 2
          && done[0].first_cycle == 20 && done[0].cycle == 21 && assembler.errors == 0,
        "cap: SQE record in two fragments");
  endfunction

  // SEGMENT STREAM
  // The receive model cuts PDU streams into segments under the window that the
  // transmit model grants, and the transmit model reassembles and decodes them.
  ero_tcp_rx_source segmenter;
  ero_tcp_tx_sink receiver;
  ero_segment_user layout;
  ero_segment_assembler assembler;
  ero_stream_source #(USER_WIDTH) beat_source;
  ero_stream_sink #(USER_WIDTH) beat_sink;
  ero_flow_source #(CREDIT_WIDTH) credit_source;
  ero_flow_sink #(CREDIT_WIDTH) credit_sink;
  ero_pdu sent_pdus[CONNS][$];
  ero_segment sent_segments[$];
  int unsigned closes_seen[CONNS];

  task automatic test_segments(ero_random rng);
    int unsigned stuck = 0;
    longint unsigned total = 0;

    layout = new();
    assembler = new(layout);
    segmenter = new(rng.split());
    segmenter.size_mode = SEGMENT_MIXED;
    segmenter.segment_min = 1;
    segmenter.segment_max = 1448;
    segmenter.stay_percent = 30;
    receiver = new(rng.split());
    receiver.reopen_delay_min = 5;
    receiver.reopen_delay_max = 60;

    for (int conn = 0; conn < CONNS; conn++) begin
      byte unsigned bytes[$];
      ero_tx_connection state;
      for (int n = 0; n < PDUS_PER_CONN; n++) begin
        ero_pdu pdu = random_pdu(rng, random_type(rng), 5000);
        pdu.encode(bytes);
        sent_pdus[conn].push_back(pdu);
      end
      total += 64'(bytes.size());
      segmenter.add_bytes(conn, bytes);
      segmenter.request_close(conn);
      state = receiver.connection(conn);
      state.mss = 1448;
      receiver.schedule_grant(conn, 64'(rng.range(1, 6000)), 0);
    end

    // Window grants ride the credit bus into the segmenter, segments ride the beat bus
    while (!(segmenter.idle() && beat_source.idle() && beat_sink.received.size() == 0)) begin
      ero_window_grant grant;
      ero_segment segment;
      ero_beat beat;

      step();
      grant = receiver.next_grant(cycle);
      if (grant != null) begin
        receiver.granted(grant);
        credit_source.push({grant.conn[CONN_ID_W-1:0], grant.bytes[CREDIT_W-1:0]});
      end
      while (credit_sink.received.size() != 0) begin
        credit_t word = credit_sink.received.pop_front();
        segmenter.grant(32'(word.conn), 32'(word.bytes));
      end
      if (beat_source.pending.size() < 4) begin
        segment = segmenter.next_segment();
        if (segment != null) begin
          beat_source.push_segment(segment, layout);
          sent_segments.push_back(segment);
        end
      end
      beat = beat_sink.get();
      if (beat != null) begin
        segment = assembler.add(beat);
        if (segment != null) begin
          ero_segment expected = sent_segments.pop_front();
          check(
              expected != null && segment.conn == expected.conn && segment.close == expected.close
                && segment.bytes == expected.bytes,
              $sformatf(
              "segment of %0d bytes on connection %0d differs from the one sent",
              segment.bytes.size(),
              segment.conn
              ));
          receiver.accept(segment, cycle);
          if (segment.close) closes_seen[segment.conn]++;
        end
      end
      stuck = (beat == null) ? stuck + 1 : 0;
      if (stuck > 5000) begin
        check(0, "segment stream made no progress for 5,000 cycles");
        break;
      end
    end

    for (int conn = 0; conn < CONNS; conn++) begin
      ero_tx_connection state = receiver.connection(conn);
      check(state.pdus.size() == sent_pdus[conn].size(), $sformatf(
            "connection %0d decoded %0d of %0d PDUs (%s)",
            conn,
            state.pdus.size(),
            sent_pdus[conn].size(),
            state.status.name()
            ));
      foreach (state.pdus[i])
      if (i < sent_pdus[conn].size()) begin
        string difference = sent_pdus[conn][i].diff(state.pdus[i]);
        check(difference == "", $sformatf("connection %0d PDU %0d: %s", conn, i, difference));
      end
      check(state.stream.size() == 0, $sformatf(
            "connection %0d has %0d bytes left", conn, state.stream.size()));
      check(closes_seen[conn] == 1, $sformatf(
            "connection %0d closed %0d times", conn, closes_seen[conn]));
    end
    check(receiver.errors == 0 && assembler.errors == 0, "segment framing or window errors");
    $display("selftest: segments %0d bytes over %0d connections in %0d beats", total, CONNS,
             beat_sink.beats_received);
  endtask

  // HOST MEMORY OVER AXI
  ero_host_memory memory;
  ero_host_memory shadow;
  ero_axi_subordinate subordinate;
  ero_axi_manager manager;

  task automatic wait_manager_idle(int unsigned limit);
    int unsigned waited = 0;
    while (!manager.idle() && waited < limit) begin
      step();
      waited++;
    end
    check(manager.idle(), "AXI manager did not finish");
  endtask

  task automatic test_memory(ero_random rng);
    longint unsigned base = 64'h0000_0012_3400_0000;
    longint unsigned addresses[$];
    int unsigned lengths[$];
    int unsigned reordered = 0;
    longint unsigned bytes_written = 0;
    longint unsigned bytes_recorded = 0;
    int unsigned errors_before;

    // Random writes, none crossing 4 KiB, then read everything back
    for (int n = 0; n < 60; n++) begin
      byte unsigned bytes[$];
      longint unsigned address = base + 64'(rng.range(0, 15) * 4096 + rng.range(0, 4095));
      int unsigned room = 4096 - 32'(address % 4096);
      int unsigned count = 32'(rng.range(1, room < 700 ? room : 700));
      rng.fill(bytes, count);
      manager.queue_write(32'(rng.range(0, 7)), address, bytes);
      shadow.write(address, bytes);
      addresses.push_back(address);
      lengths.push_back(count);
      bytes_written += 64'(count);
    end
    wait_manager_idle(20000);
    foreach (subordinate.records[i]) bytes_recorded += 64'(subordinate.records[i].byte_count());
    check(bytes_recorded == bytes_written, $sformatf(
          "recorded %0d of %0d bytes", bytes_recorded, bytes_written));

    foreach (addresses[i]) begin
      longint unsigned first = addresses[i] & ~64'd63;
      manager.queue_read(32'(rng.range(0, 7)), first,
                         32'((addresses[i] + 64'(lengths[i]) - first + 63) / 64));
    end
    wait_manager_idle(20000);
    check(manager.read_done.size() == addresses.size(), "read count");
    foreach (manager.read_done[i]) begin
      ero_axi_burst burst = manager.read_done[i];
      for (int unsigned n = 0; n < burst.beats; n++)
      for (int lane = 0; lane < 64; lane++) begin
        longint unsigned address = burst.address + 64'(n * 64 + 32'(lane));
        if (manager.read_data[i][n][8*lane+:8] != shadow.read_byte(address)) begin
          check(0, $sformatf(
                "read back %h: %02h, expected %02h",
                address,
                manager.read_data[i][n][8*lane+:8],
                shadow.read_byte(
                    address
                )
                ));
          break;
        end
      end
    end
    for (int i = 1; i < manager.read_done.size(); i++) begin
      int found[$] = addresses.find_first_index(
      x
      ) with ((x & ~64'd63) == manager.read_done[i].address);
      int previous[$] = addresses.find_first_index(
      x
      ) with ((x & ~64'd63) == manager.read_done[i-1].address);
      if (found.size() != 0 && previous.size() != 0 && found[0] < previous[0]) reordered++;
    end
    check(reordered != 0, "no read completed out of issue order across IDs");

    // Failing region: SLVERR and memory left alone
    begin
      byte unsigned bytes[$];
      longint unsigned address = base + 20 * 4096;
      rng.fill(bytes, 128);
      subordinate.fail_region(address, 4096);
      manager.write_done.delete();
      manager.queue_write(1, address, bytes);
      wait_manager_idle(2000);
      check(manager.write_done.size() == 1 && manager.write_done[0].resp == AXI_RESP_SLVERR,
            "SLVERR on the failing region");
      check(!memory.written(address), "failing region was written");
    end

    // Stalled region: the response waits for the release, other IDs go on
    begin
      byte unsigned bytes[$];
      longint unsigned stalled_address = base + 24 * 4096;
      longint unsigned free_address = base + 25 * 4096;
      rng.fill(bytes, 256);
      subordinate.stall_region(stalled_address, 4096);
      manager.write_done.delete();
      manager.queue_write(3, stalled_address, bytes);
      manager.queue_write(4, free_address, bytes);
      repeat (300) step();
      check(manager.write_done.size() == 1 && manager.write_done[0].id == 4,
            "stalled region answered, or the other ID held back");
      subordinate.release_region(stalled_address);
      wait_manager_idle(2000);
      check(manager.write_done.size() == 2, "stalled write not answered after release");
    end

    // A burst across 4 KiB must be flagged
    begin
      byte unsigned bytes[$];
      rng.fill(bytes, 128);
      errors_before = subordinate.errors;
      subordinate.report_errors = 1'b0;
      manager.queue_write(5, base + 30 * 4096 - 64, bytes);
      wait_manager_idle(2000);
      subordinate.report_errors = 1'b1;
      check(subordinate.errors > errors_before, "4 KiB crossing not flagged");
    end
    $display("selftest: memory %0d writes, %0d reads, %0d reordered completions",
             subordinate.writes_done, subordinate.reads_done, reordered);
  endtask

  // AXI4-LITE
  ero_axil_manager lite;

  task automatic test_lite(ero_random rng);
    bit [31:0] values[16];
    bit [31:0] data;
    bit [ 1:0] resp;
    for (int i = 0; i < 16; i++) begin
      values[i] = rng.next32();
      lite.write(16'(i * 4), values[i], resp);
      check(resp == 2'b00, "AXI4-Lite write response");
    end
    lite.write(8, 32'hFFFF_FFFF, resp, 4'b0010);
    values[2][15:8] = 8'hFF;
    for (int i = 15; i >= 0; i--) begin
      lite.read(16'(i * 4), data, resp);
      check(data == values[i] && resp == 2'b00, $sformatf("AXI4-Lite read %0d: %h", i, data));
    end
    lite.read(16'h80, data, resp);
    check(resp == 2'b10, "AXI4-Lite error response");
  endtask

  // WATCHDOG
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $error("selftest: watchdog at %0d cycles", cycle);
    $display("FAIL tb_model_selftest: watchdog");
    $finish;
  end

  // MAIN
  initial begin
    ero_random   rng;
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    rng = new(64'(seed));
    $display("selftest: seed %0d", seed);

    beat_source = new(segment_bus, rng.split());
    beat_source.gap_percent = 20;
    beat_sink = new(segment_bus, rng.split());
    beat_sink.ready_percent = 70;
    credit_source = new(credit_bus, rng.split());
    credit_source.gap_percent = 30;
    credit_sink = new(credit_bus, rng.split());
    credit_sink.ready_percent = 60;
    memory = new();
    shadow = new();
    subordinate = new(axi, rng.split(), memory);
    subordinate.latency_min = 2;
    subordinate.latency_max = 60;
    subordinate.aw_ready_percent = 70;
    subordinate.w_ready_percent = 80;
    subordinate.ar_ready_percent = 70;
    subordinate.r_gap_percent = 10;
    subordinate.read_interleave = 1'b1;
    manager = new(axi, rng.split());
    lite = new(axil, rng.split());
    lite.init();

    fork
      beat_source.run();
      beat_sink.run();
      credit_source.run();
      credit_sink.run();
      subordinate.run();
      manager.run();
    join_none

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    step();

    test_crc(rng);
    test_pdu_layout(rng);
    test_pdu_round_trip(rng);
    test_pdu_malformed(rng);
    test_rx_model(rng);
    test_credit_lives();
    test_tx_model(rng);
    test_cap_assembler(rng);
    test_segments(rng);
    test_memory(rng);
    test_lite(rng);

    if (failures == 0)
      $display("PASS tb_model_selftest: %0d checks, %0d cycles, seed %0d", checks, cycle, seed);
    else begin
      $error("selftest: %0d failures", failures);
      $display("FAIL tb_model_selftest: %0d of %0d checks failed, seed %0d", failures, checks,
               seed);
    end
    $finish;
  end
endmodule
