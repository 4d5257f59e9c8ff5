// STIMULUS
function automatic ero_work_request make_request(int unsigned conn, int unsigned kind);
  ero_work_request request;
  wr_op_e ops[6] = '{WR_CAPSULE_RESP, WR_R2T, WR_H2C_DATA, WR_C2H_DATA, WR_CAPSULE_CMD, WR_RAW};
  request = new(ops[kind]);
  request.conn = conn;
  request.notify = below(100) < 60;
  request.cookie = {32'(rng.next32()), 32'(rng.next32())};
  request.cccid = 16'(rng.next32());
  request.ttag = 16'(rng.next32());
  request.data_off = 32'(below(100000));
  request.pay_addr = 64'(below(1 << 20));
  // Each connection reads its own region, so a read can be stalled or failed by connection.
  if (test_name inside {"fence", "fence_intake"})
    request.pay_addr = 64'(conn) * REGION_BYTES + 64'(below(1 << 19));
  foreach (request.cqe[i]) request.cqe[i] = 8'(rng.next32());
  foreach (request.sqe[i]) request.sqe[i] = 8'(rng.next32());
  case (request.op)
    WR_H2C_DATA, WR_C2H_DATA: begin
      request.data_len = 32'(1 + below(below(100) < 30 ? 200 : 9000));
      request.last = below(100) < 50;
      request.success = request.op == WR_C2H_DATA && request.last && below(100) < 50;
    end
    WR_R2T: begin
      request.data_len = 32'(1 + below(50000));
      request.add_inline_extent(64'h1000, 4096);
    end
    WR_CAPSULE_CMD: begin
      request.context_setup = below(100) < 30;
      if (request.context_setup) begin
        request.data_len = 32'(4096);
        request.add_inline_extent(64'h2000, 4096);
      end else begin
        request.data_len = 32'(below(100) < 50 ? 0 : 1 + below(3000));
      end
    end
    WR_RAW: begin
      ero_pdu pdu;
      byte unsigned bytes[$];
      pdu = new(below(2) == 0 ? PDU_IC_RESP : PDU_C2H_TERM_REQ);
      pdu.fei = 32'(rng.next32());
      pdu.max_value = 32'(rng.next32());
      pdu.encode(bytes);
      request.raw_header = bytes;
    end
    default: ;
  endcase
  return request;
endfunction

task automatic configure(int unsigned conn, ero_conn_mode mode);
  @(posedge clk);
  cfg_valid <= 1'b1;
  cfg.conn  <= CONN_ID_W'(conn);
  cfg.mode  <= mode.pack();
  @(posedge clk);
  cfg_valid <= 1'b0;
endtask

task automatic run_random(int unsigned count);
  int unsigned codes[6] = '{0, 1, 3, 7, 15, 31};
  for (int conn = 0; conn < CONNS; conn++) begin
    modes[conn].hdgst = below(2) == 1;
    modes[conn].ddgst = below(2) == 1;
    modes[conn].tx_pda = 5'(codes[below(6)]);
    modes[conn].maxh2c = 64 + below(8000);
    modes[conn].mss = 128 + below(3000);
    // Fence runs send long segments, so a drop can meet a segment not yet wholly cut.
    if (test_name == "fence") modes[conn].mss = 4096 + below(4865);
    modes[conn].weight = 1 + below(4);
  end
  for (int i = 0; i < count; i++) begin
    pending.push_back(make_request(below(CONNS), below(6)));
  end
endtask

// One connection of 4 KiB C2HData with both digests, or back-to-back CapsuleResp
task automatic run_rate(bit data);
  for (int conn = 0; conn < CONNS; conn++) begin
    modes[conn].hdgst = 1;
    modes[conn].ddgst = 1;
    modes[conn].tx_pda = 0;
    modes[conn].mss = data ? 8960 : 1448;
    modes[conn].weight = 1;
  end
  for (int i = 0; i < (data ? 600 : 4000); i++) begin
    ero_work_request request;
    request = make_request(i % CONNS, data ? 3 : 0);
    request.notify = 0;
    if (data) begin
      request.data_len = 4096;
      request.pay_addr = 64'(i % 64) << 12;
    end
    pending.push_back(request);
  end
endtask
