// FIRMWARE KIT
// Register steps that firmware takes around a connection's life, each with its checks.
class ero_ctl_kit;
  ero_env env;
  ero_reg_map map;
  bit irq_level[longint unsigned];  // o_irq sampled at each rising edge, by edge number
  local bit watching;

  // IRQ_STATUS reads of one poll: request and response edges and the value
  longint unsigned poll_request[$];
  longint unsigned poll_response[$];
  bit [31:0] poll_value[$];
  longint unsigned pop_request;  // edges of the last FAULT_POP write
  longint unsigned pop_response;

  function new(ero_env env);
    this.env = env;
    map = new(env.conns, env.contexts, env.rxbuf_bytes);
  endfunction

  function void check(bit condition, string text);
    if (!condition) env.fail(text);
  endfunction

  function void phase(string name);
    $display("ctl: cycle %0d %s", env.cycle, name);
  endfunction

  // The environment has no interface for o_irq, so it is read by its path in the testbench.
  function bit irq();
    return $root.tb_top.irq;
  endfunction

  task start_watch();
    if (watching) return;
    watching = 1'b1;
    fork
      forever begin
        @(posedge env.rx_vif.clk);
        irq_level[env.lite.cycle+1] = irq();
      end
    join_none
  endtask

  // Edge number of the rising edge ahead
  function longint unsigned next_edge();
    return env.lite.cycle + 1;
  endfunction

  // FIRMWARE POLLING
  task quiet();
    env.polling = 1'b0;
    while (env.poll_busy) env.wait_cycles(1);
  endtask

  function void resume();
    env.polling = 1'b1;
  endfunction

  // REGISTER ACCESS
  task read(bit [15:0] address, output bit [31:0] value);
    env.firmware.read(address, value);
  endtask

  task write(bit [15:0] address, bit [31:0] value);
    env.firmware.write(address, value);
  endtask

  task expect_reg(bit [15:0] address, bit [31:0] expected, string what,
                  bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] value;
    read(address, value);
    check((value & mask) == (expected & mask), $sformatf(
          "%s: register %h reads %h, expected %h (bits %h)", what, address, value, expected, mask));
  endtask

  task conn_status(int unsigned conn, output bit [31:0] value);
    write(REG_MODE_CONN, 32'(conn));
    read(REG_CONN_STATUS, value);
  endtask

  task expect_conn_status(int unsigned conn, bit [31:0] expected, string what);
    bit [31:0] value;
    conn_status(conn, value);
    check(value == expected, $sformatf(
          "%s: CONN_STATUS of connection %0d reads %h, expected %h", what, conn, value, expected));
  endtask

  task digest_errors(int unsigned conn, output bit [31:0] value);
    write(REG_MODE_CONN, 32'(conn));
    read(REG_DIGEST_ERRS, value);
  endtask

  // Polls CONN_STATUS until the bits of mask read as want; running out is a failure
  task wait_conn_status(int unsigned conn, bit [31:0] want, bit [31:0] mask, int unsigned limit,
                        string what, output bit done);
    bit [31:0] value;
    longint unsigned start = env.cycle;
    done = 1'b0;
    do begin
      conn_status(conn, value);
      if ((value & mask) == want) begin
        done = 1'b1;
        return;
      end
      env.wait_cycles(20);
    end while (env.cycle - start < 64'(limit));
    env.fail($sformatf(
             "%s: CONN_STATUS of connection %0d reads %h after %0d cycles, waiting for %h (bits %h)",
             what,
             conn,
             value,
             limit,
             want,
             mask
             ));
  endtask

  // IRQ_STATUS read back to back until the bits of mask are all set, or the limit runs out
  task poll_irq(bit [31:0] mask, int unsigned limit, output bit [31:0] value);
    longint unsigned start = env.cycle;
    int unsigned delay = env.lite.response_delay_max;
    env.lite.response_delay_max = 0;
    poll_request.delete();
    poll_response.delete();
    poll_value.delete();
    do begin
      read(REG_IRQ_STATUS, value);
      poll_request.push_back(env.lite.request_cycle);
      poll_response.push_back(env.lite.response_first);
      poll_value.push_back(value);
    end while ((value & mask) != mask && env.cycle - start < 64'(limit));
    env.lite.response_delay_max = delay;
  endtask

  // o_irq against the reads of the last poll, with IRQ_ENABLE at enable: a read that saw the
  // status low was taken no later than its response, so o_irq must still be low two edges after
  // its request; one that saw it high was taken no earlier than its request, so o_irq is high
  // one edge after its response.
  function void check_poll(bit [31:0] enable, string what);
    foreach (poll_value[i]) begin
      bit raised = (poll_value[i] & enable) != 0;
      for (longint unsigned e = poll_request[i] - 1; e <= poll_request[i] + 1; e++)
      if (!raised && irq_level.exists(e) && irq_level[e])
        env.fail($sformatf(
                 "%s: o_irq high at edge %0d, an IRQ_STATUS read requested at edge %0d saw %h",
                 what,
                 e,
                 poll_request[i],
                 poll_value[i]
                 ));
      if (raised && irq_level.exists(poll_response[i] + 1) && !irq_level[poll_response[i]+1])
        env.fail($sformatf(
                 "%s: o_irq low at edge %0d, an IRQ_STATUS read answered at edge %0d saw %h",
                 what,
                 poll_response[i] + 1,
                 poll_response[i],
                 poll_value[i]
                 ));
    end
  endfunction

  // A write changes o_irq to level: the write takes effect between its request and its
  // response, and o_irq follows one edge after that.
  task expect_irq_change(bit level, longint unsigned request, longint unsigned response,
                         string what);
    longint unsigned changed = 0;
    env.wait_cycles(4);
    if (irq_level.exists(request) && irq_level[request] == level) begin
      env.fail($sformatf(
               "%s: o_irq already %0d when the write was taken at edge %0d", what, level, request));
      return;
    end
    for (longint unsigned e = request; e < next_edge(); e++)
      if (irq_level.exists(e) && irq_level[e] == level) begin
        changed = e;
        break;
      end
    if (changed == 0) begin
      env.fail($sformatf(
               "%s: o_irq never went to %0d after the write at edge %0d", what, level, request));
      return;
    end
    check(changed >= request + 2 && changed <= response + 2, $sformatf(
          "%s: o_irq went to %0d at edge %0d, the write was taken at edge %0d and answered at %0d",
          what,
          level,
          changed,
          request,
          response
          ));
    for (longint unsigned e = changed; e < next_edge(); e++)
      if (irq_level.exists(e) && irq_level[e] != level) begin
        env.fail($sformatf("%s: o_irq went back to %0d at edge %0d", what, !level, e));
        break;
      end
  endtask

  task expect_irq_after_write(bit level, string what);
    expect_irq_change(level, env.lite.request_cycle, env.lite.response_first, what);
  endtask

  function void expect_irq(bit level, string what);
    check(irq() == level, $sformatf("%s: o_irq is %0d, expected %0d", what, irq(), level));
  endfunction

  // MODE COMMANDS
  function ero_conn_mode disabled_mode(role_e role, int unsigned guar, int unsigned cap);
    ero_conn_mode mode = env.new_mode(role, guar, cap);
    mode.enable = 1'b0;
    return mode;
  endfunction

  // A commit and its outcome; a refused one leaves the entry as it was and REFUSED set until the
  // next command
  task commit(int unsigned conn, ero_conn_mode mode, bit refuse, int unsigned reason, string what,
              input bit retry = 1'b0);
    ero_mode_words words = new();
    ero_mode_words earlier = new();
    ero_mode_words after = new();
    bit [31:0] status;
    bit refused;
    int unsigned got;

    if (refuse) env.firmware.load(conn, earlier, status);
    words.from_mode(mode);
    if (retry) env.firmware.commit_disable(conn, words, refused, got);
    else env.firmware.commit(conn, words, refused, got);
    if (!refuse) begin
      check(!refused, $sformatf("%s: refused with reason %0d", what, got));
      env.firmware.load(conn, after, status);
      check(words.diff(after) == "", $sformatf(
            "%s: loaded entry differs:%s", what, words.diff(after)));
      return;
    end
    check(refused && got == reason, $sformatf(
          "%s: REFUSED %0d REASON %0d, expected reason %0d", what, refused, got, reason));
    read(REG_MODE_CMD, status);
    check(status[1] && 32'(status[7:4]) == reason && (status & ~32'hF3) == 0, $sformatf(
          "%s: MODE_CMD reads %h before the next command", what, status));
    env.firmware.load(conn, after, status);
    check(!status[1], $sformatf("%s: REFUSED still set after the next command", what));
    check(earlier.diff(after) == "", $sformatf("%s: the entry changed:%s", what, earlier.diff(after)
          ));
  endtask

  // FENCE, CLOSE AND DISABLE
  // Bytes accepted on rx up to the FENCE write's response may still be taken
  task fence(int unsigned conn);
    env.intake.fence(conn);
    env.firmware.write(REG_FENCE, 32'(conn));
    env.model.fence_written(conn, env.arrived_bytes(conn), env.cycle);
    env.credit.fence(conn, env.cycle);
  endtask

  // The fence-complete entry has been seen
  function void fence_done(int unsigned conn);
    ero_work_request dropped[$];
    env.model.fence_complete(conn, env.cycle);
    if (env.tx == null) return;
    env.tx.model.fence_complete(conn, dropped);
    if (env.tx.streams.exists(conn)) env.tx.streams[conn].bytes.delete();
    foreach (dropped[i]) begin
      if (env.intake.stored.exists(conn) && env.intake.stored[conn] != 0) env.intake.stored[conn]--;
      if (env.intake.pool_used != 0) env.intake.pool_used--;
    end
  endfunction

  function void close(int unsigned conn);
    env.tcp.request_close(conn);
  endfunction

  // Oldest fault entry, checked and removed
  task pop_fault(int unsigned conn, err_code_e code, string what);
    bit [31:0] count;
    bit [31:0] head;
    bit [31:0] expected = {1'b1, 10'd0, 5'(code), 6'd0, 10'(conn)};
    read(REG_FAULT_STATUS, count);
    read(REG_FAULT_HEAD, head);
    check(count != 0 && head == expected, $sformatf(
          "%s: FAULT_STATUS %0d, FAULT_HEAD %h, expected an entry %h", what, count, head, expected
          ));
    if (head[31]) fence_done(32'(head[9:0]));
    write(REG_FAULT_POP, 32'd1);
    pop_request  = env.lite.request_cycle;
    pop_response = env.lite.response_first;
    if (count != 0)
      expect_reg(REG_FAULT_STATUS, count - 1, $sformatf("%s: FAULT_STATUS after the pop", what));
  endtask

  // Waits for the fence-complete entry of a connection, bounded
  task wait_fault(int unsigned limit, string what, output bit done);
    bit [31:0] count;
    longint unsigned start = env.cycle;
    done = 1'b0;
    do begin
      read(REG_FAULT_STATUS, count);
      if (count != 0) begin
        done = 1'b1;
        return;
      end
      env.wait_cycles(20);
    end while (env.cycle - start < 64'(limit));
    env.fail($sformatf("%s: no fault entry after %0d cycles", what, limit));
  endtask

  // Disable of a fenced, closed and reported-off connection, which returns its G
  task disable_conn(int unsigned conn, string what);
    ero_conn_mode mode = env.modes[conn].copy();
    bit [31:0] prior;
    read(REG_GUAR_FREE, prior);
    mode.enable = 1'b0;
    commit(conn, mode, 1'b0, 0, what, 1'b1);
    env.credit.disable_connection(conn, env.firmware.disable_response);
    expect_reg(REG_GUAR_FREE, prior + 32'(mode.guar), $sformatf("%s: GUAR_FREE", what));
    env.guar_given -= mode.guar;
    env.modes[conn].enable = 1'b0;
    env.model.disable_connection(conn);
    env.intake.enabled[conn] = 1'b0;
  endtask

  // Stream state of the testbench for a connection that starts again from offset 0. Its send
  // window stays closed until the enable has been committed, because credit offered before that
  // is dropped.
  function void fresh(int unsigned conn);
    env.tcp.connections.delete(conn);
    foreach (env.tcp.active[i])
    if (env.tcp.active[i] == conn) begin
      env.tcp.active.delete(i);
      break;
    end
    env.arrived[conn] = 0;
    env.ahead[conn]   = 0;
    env.dues.delete(conn);
    env.in_flight.delete(conn);
    env.board.restart(conn);
    env.intake.held.delete(conn);
    if (env.tx == null) return;
    env.tx.model.restart(conn);
    env.tx.windows.delete(conn);
    env.tx.close_window(conn);
    env.tx.segment_bytes[conn] = 0;
    env.tx.released[conn] = 0;
    if (env.tx.streams.exists(conn)) env.tx.streams[conn].bytes.delete();
    env.tx.broken.delete(conn);
  endfunction

  // Whole exception queue record as firmware reads it, checked against the model
  task take_raw(string what);
    ero_cap_record record;
    env.firmware.pop_exception(record);
    if (record == null) begin
      env.fail($sformatf("%s: exception queue empty", what));
      return;
    end
    env.raw_records_read++;
    env.board.raw_record(record);
  endtask

  // Until every byte queued for the connection has arrived and its records have left cap
  task wait_records(int unsigned conn, int unsigned limit, string what);
    longint unsigned start = env.cycle;
    while (env.tcp.connection(
        conn
    ).pending.size() != 0 || env.in_flight[conn].size() != 0 || env.model.connection(
        conn
    ).records.size() != 0 || env.model.connection(
        conn
    ).completions.size() != 0) begin
      env.wait_cycles(1);
      if (env.cycle - start == 64'(limit)) begin
        env.fail($sformatf(
                 "%s: connection %0d not drained after %0d cycles:%s",
                 what,
                 conn,
                 limit,
                 env.pending_summary()
                 ));
        return;
      end
    end
  endtask

  task take_error(string what);
    ero_error_entry entry;
    bit fatal;
    env.firmware.pop_error(entry, fatal);
    if (entry == null) begin
      env.fail($sformatf("%s: error log empty", what));
      return;
    end
    env.log_entries_read++;
    env.board.error_entry(entry, fatal);
  endtask
endclass

// REGISTER FIELDS
// Every field of every register after the checks of the regs test: reset values, writable bits,
// read-only and write-only registers, reserved bits, unmapped addresses, MODE_CONN, each
// refusal reason, the queues and the interrupt.
class ero_test_regs_fields extends ero_test_regs;
  ero_ctl_kit kit;

  function new(ero_env env);
    super.new(env);
    kit = new(env);
    watchdog = 3_000_000;
  endfunction

  local function bit [31:0] random_word();
    return env.rng.next32();
  endfunction

  task reset_values();
    bit [31:0] value;
    int unsigned loads[$];
    foreach (kit.map.regs[i]) begin
      ero_reg_spec spec = kit.map.regs[i];
      kit.read(spec.address, value);
      check(((value ^ spec.reset) & spec.reset_known) == 0, $sformatf(
            "%s reads %h after reset, expected %h (bits %h)",
            spec.name,
            value,
            spec.reset,
            spec.reset_known
            ));
      check((value & ~spec.fields) == 0, $sformatf(
            "%s reads %h after reset, reserved bits %h set", spec.name, value, value & ~spec.fields
            ));
    end

    // The sweep clears every entry of the mode table
    if (reduced()) for (int unsigned conn = 0; conn < env.conns; conn++) loads.push_back(conn);
    else loads = '{0, 1, env.conns / 2, env.conns - 1, env.rng.range(2, env.conns - 2)};
    foreach (loads[i]) begin
      ero_mode_words words = new();
      ero_mode_words zero = new();
      bit [31:0] status;
      env.firmware.load(loads[i], words, status);
      check(status == 0, $sformatf(
            "load of connection %0d after reset: MODE_CMD %h", loads[i], status));
      check(zero.diff(words) == "", $sformatf(
            "entry of connection %0d after reset:%s", loads[i], zero.diff(words)));
      kit.expect_conn_status(loads[i], 0, "after reset");
      kit.digest_errors(loads[i], value);
      check(value == 0, $sformatf(
            "DIGEST_ERRS of connection %0d reads %h after reset", loads[i], value));
    end
  endtask

  // Writable bits hold ones, zeros and random words; read-only bits ignore both
  task read_write();
    bit [31:0] value;
    bit [31:0] prior;
    foreach (kit.map.regs[i]) begin
      ero_reg_spec spec = kit.map.regs[i];
      bit [31:0] patterns[$];
      bit [31:0] word = random_word();
      patterns = '{32'hFFFF_FFFF, 32'h0, word, ~word};

      // WR_CAP takes field values (5..0) in its range 1..32 and ignores the others; bits above
      // the field are reserved and play no part
      if (spec.address == REG_WR_CAP) begin
        bit [31:0] ignored[5] = '{32'd0, 32'd33, 32'd63, 32'hFFFF_FFC0, 32'hFFFF_FFFF};
        int unsigned kept = env.rng.range(2, 31);
        kit.write(REG_WR_CAP, 32'h8000_0040 | 32'(kept));
        kit.expect_reg(REG_WR_CAP, 32'(kept), "WR_CAP written with reserved bits set");
        foreach (ignored[k]) begin
          kit.write(REG_WR_CAP, ignored[k]);
          kit.expect_reg(REG_WR_CAP, 32'(kept), $sformatf("WR_CAP written %h", ignored[k]));
        end
        patterns = '{32'd1, 32'd32, 32'(kept)};
      end
      case (spec.access)
        ACCESS_RW: begin
          foreach (patterns[k]) begin
            kit.write(spec.address, patterns[k]);
            kit.read(spec.address, value);
            check(value == (patterns[k] & spec.writable), $sformatf(
                  "%s written %h reads %h, expected %h",
                  spec.name,
                  patterns[k],
                  value,
                  patterns[k] & spec.writable
                  ));
          end
          kit.write(spec.address, spec.reset);
        end
        ACCESS_RO, ACCESS_CLEAR: begin
          kit.read(spec.address, prior);
          foreach (patterns[k]) begin
            kit.write(spec.address, patterns[k]);
            kit.read(spec.address, value);
            check(value == prior, $sformatf(
                  "%s reads %h after a write of %h, %h before", spec.name, value, patterns[k], prior
                  ));
          end
        end
        default: ;
      endcase
    end
    kit.expect_irq(1'b0, "IRQ_ENABLE written with every status bit clear");
  endtask

  // Write-only registers read zero; their writes on an idle engine change nothing
  task write_only();
    kit.write(REG_FENCE, 32'd0);
    kit.write(REG_FAULT_POP, 32'hFFFF_FFFF);
    kit.write(REG_ERR_POP, 32'hFFFF_FFFF);
    kit.write(REG_EXQ_POP, 32'hFFFF_FFFF);
    kit.expect_reg(REG_FENCE, 0, "FENCE after a write");
    kit.expect_reg(REG_FAULT_POP, 0, "FAULT_POP after a write");
    kit.expect_reg(REG_ERR_POP, 0, "ERR_POP after a write");
    kit.expect_reg(REG_EXQ_POP, 0, "EXQ_POP after a write");
    kit.expect_conn_status(0, 0, "FENCE of a disabled connection");
    kit.expect_reg(REG_FAULT_STATUS, 0, "FAULT_STATUS after FENCE of a disabled connection");
    kit.expect_reg(REG_ERR_STATUS, 0, "ERR_STATUS after ERR_POP of an empty log");
    kit.expect_reg(REG_EXQ_STATUS, 0, "EXQ_STATUS after EXQ_POP of an empty queue");
    kit.expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after the pops");
  endtask

  // Unmapped addresses read zero with OKAY, take writes with OKAY, and alias no register
  task unmapped();
    bit [31:0] held  [bit [15:0]];
    bit [31:0] value;
    bit [15:0] others[$];

    foreach (kit.map.regs[i])
      if (kit.map.regs[i].access == ACCESS_RW) begin
        bit [31:0] word = random_word() & kit.map.regs[i].writable;
        if (kit.map.regs[i].address == REG_IRQ_ENABLE) word = 0;
        if (kit.map.regs[i].address == REG_WR_CAP) word = 32'(env.rng.range(1, 32));
        kit.write(kit.map.regs[i].address, word);
        held[kit.map.regs[i].address] = word;
      end

    for (int unsigned address = 0; address < 16'h600; address += 4)
      if (kit.map.find(16'(address)) == null) others.push_back(16'(address));
    foreach (kit.map.regs[i]) begin
      bit [15:0] high[5] = '{16'h0800, 16'h1000, 16'h2000, 16'h4000, 16'h8000};
      foreach (high[k]) others.push_back(kit.map.regs[i].address | high[k]);
    end
    repeat (32) others.push_back(16'(env.rng.range(32'h600 / 4, 32'hFFFF / 4) * 4));
    foreach (others[i]) begin
      if (kit.map.find(others[i]) != null) continue;
      kit.read(others[i], value);
      check(value == 0, $sformatf("unmapped address %h reads %h", others[i], value));
      kit.write(others[i], (others[i] < 16'h600) ? 32'hFFFF_FFFF : 32'h0);
    end

    foreach (held[address]) begin
      kit.read(address, value);
      check(value == held[address], $sformatf(
            "register %h reads %h after writes to unmapped addresses, %h written",
            address,
            value,
            held[address]
            ));
    end
    foreach (kit.map.regs[i])
      if (kit.map.regs[i].access == ACCESS_RW)
        kit.write(kit.map.regs[i].address, kit.map.regs[i].reset);
    kit.expect_conn_status(0, 0, "after the unmapped writes");
    kit.expect_reg(REG_GUAR_FREE, env.guar_pool(), "GUAR_FREE after the unmapped writes");
  endtask

  // Bits of MODE_CONN at and above log2(CONNS) are not kept and select nothing
  task mode_conn();
    int unsigned bits = $clog2(env.conns);
    int unsigned conn = env.conns - 1;
    ero_conn_mode mode = kit.disabled_mode(ROLE_TARGET, 320, 192);
    ero_mode_words words = new();
    ero_mode_words loaded = new();
    bit [31:0] status;

    for (int unsigned i = 0; i < 8; i++) begin
      bit [31:0] select = env.rng.next32();
      kit.write(REG_MODE_CONN, select);
      kit.expect_reg(REG_MODE_CONN, select & 32'(env.conns - 1), $sformatf(
                     "MODE_CONN written %h", select));
    end

    mode.weight = 7;
    mode.mss = 999;
    words.from_mode(mode);
    kit.write(REG_MODE_CONN, 32'(conn) | (32'hFFFF_FFFF << bits));
    env.firmware.stage(words);
    kit.write(REG_MODE_CMD, MODE_CMD_COMMIT);
    do kit.read(REG_MODE_CMD, status); while (status[0]);
    check(status == 0, $sformatf("commit with MODE_CONN's upper bits set: MODE_CMD %h", status));
    env.firmware.load(conn, loaded, status);
    check(words.diff(loaded) == "", $sformatf(
          "commit with MODE_CONN's upper bits set went elsewhere:%s", words.diff(loaded)));
    env.firmware.load(conn - 1, loaded, status);
    check(loaded.ctrl == 0 && loaded.mss == 0, $sformatf(
          "connection %0d changed by a commit to %0d", conn - 1, conn));
  endtask

  // Every refusal reason, each with its neighbour that is taken
  task refusals();
    int unsigned pool = env.guar_pool();
    ero_conn_mode mode = kit.disabled_mode(ROLE_INITIATOR, 256, 128);
    ero_conn_mode base = mode.copy();
    int unsigned sizes[6] = '{0, 4092, 4095, 4097, 4098, 65535};
    bit done;

    kit.commit(0, mode, 1'b0, 0, "disabled entry");

    // Reason 2: G and K
    mode.guar = 0;
    kit.commit(0, mode, 1'b1, REASON_SHARE, "G 0");
    mode.guar = 64;
    kit.commit(0, mode, 1'b1, REASON_SHARE, "G 64");
    mode.guar = 130;
    kit.commit(0, mode, 1'b1, REASON_SHARE, "G 130");
    mode.guar = 128;
    kit.commit(0, mode, 1'b0, 0, "G 128");
    mode.cap = 32;
    kit.commit(0, mode, 1'b1, REASON_SHARE, "K 32");
    mode.cap = 0;
    kit.commit(0, mode, 1'b0, 0, "K 0");

    // Reason 4: every alignment code in both directions
    for (int unsigned code = 0; code < 32; code++) begin
      bit good = code inside {0, 1, 3, 7, 15, 31};
      mode = base.copy();
      mode.rx_pda = 5'(code);
      kit.commit(0, mode, !good, REASON_ALIGN, $sformatf("receive alignment code %0d", code));
      mode = base.copy();
      mode.tx_pda = 5'(code);
      kit.commit(0, mode, !good, REASON_ALIGN, $sformatf("transmit alignment code %0d", code));
    end

    // Reason 5: weight and MSS
    mode = base.copy();
    mode.weight = 0;
    kit.commit(0, mode, 1'b1, REASON_WEIGHT_MSS, "WEIGHT 0");
    mode.weight = 1;
    kit.commit(0, mode, 1'b0, 0, "WEIGHT 1");
    mode.mss = 127;
    kit.commit(0, mode, 1'b1, REASON_WEIGHT_MSS, "MSS 127");
    mode.mss = 128;
    kit.commit(0, mode, 1'b0, 0, "MSS 128");

    // Reason 7: maximum H2C data size
    mode = base.copy();
    foreach (sizes[i]) begin
      mode.maxh2c = sizes[i];
      kit.commit(0, mode, 1'b1, REASON_MAXH2C, $sformatf("MAXH2C %0d", sizes[i]));
    end
    mode.maxh2c = 4096;
    kit.commit(0, mode, 1'b0, 0, "MAXH2C 4,096");
    mode.maxh2c = 4100;
    kit.commit(0, mode, 1'b0, 0, "MAXH2C 4,100");

    // Reason 3: G against GUAR_FREE
    mode = env.new_mode(ROLE_INITIATOR, pool + 64, 0);
    kit.commit(0, mode, 1'b1, REASON_GUAR_FREE, "enable with G above GUAR_FREE");

    // Reason 1: role, G and K of an enabled connection
    mode = env.new_mode(ROLE_INITIATOR, 256, 128);
    env.enable(1, mode);
    kit.expect_reg(REG_GUAR_FREE, pool - 256, "GUAR_FREE after an enable");
    kit.expect_conn_status(1, 32'h1, "enabled");
    mode = env.modes[1].copy();
    mode.guar = 320;
    kit.commit(1, mode, 1'b1, REASON_ROLE, "G change while enabled");
    mode = env.modes[1].copy();
    mode.cap = 192;
    kit.commit(1, mode, 1'b1, REASON_ROLE, "K change while enabled");
    mode = env.modes[1].copy();
    mode.role = ROLE_TARGET;
    kit.commit(1, mode, 1'b1, REASON_ROLE, "role change while enabled");
    mode = env.modes[1].copy();
    mode.weight = (mode.weight % 15) + 1;
    kit.commit(1, mode, 1'b0, 0, "weight change while enabled");
    env.modes[1] = mode;
  endtask

  // Exception queue, error log and fault FIFO against IRQ_STATUS, IRQ_ENABLE and o_irq
  task irq_and_queues();
    bit [31:0] status;
    bit [31:0] value;
    bit [31:0] prior;
    byte unsigned bytes[$];
    bit [15:0] cid = 16'(env.rng.next32());
    ero_cap_record expected;
    ero_rx_connection_model state;
    int unsigned length;
    bit [15:0] addresses[4];

    env.enable(0, env.new_mode(ROLE_INITIATOR, 256, 0));
    env.enable(2, env.new_mode(ROLE_TARGET, 256, 0));
    kit.write(REG_IRQ_ENABLE, 0);

    // Exception queue
    greet(0);
    kit.poll_irq(32'h1 << IRQ_EXQ, 20_000, status);
    check(status == (32'h1 << IRQ_EXQ), $sformatf("IRQ_STATUS %h with a raw record waiting", status
          ));
    kit.check_poll(0, "raw record, interrupt disabled");
    kit.read(REG_EXQ_STATUS, status);
    state = env.model.connection(0);
    expected = state.raw_records[0];
    length = expected.bytes.size();
    check(status == {1'b1, 5'd1, 1'b0, 9'(length), 6'd0, 10'd0}, $sformatf(
          "EXQ_STATUS %h, expected one record of %0d bytes of connection 0",
          status,
          expected.bytes.size()
          ));
    for (int unsigned i = 0; i < 64; i++) begin
      bit [31:0] word = '0;
      for (int unsigned b = 0; b < 4; b++)
      if (4 * i + b < expected.bytes.size()) word[8*b+:8] = expected.bytes[4*i+b];
      kit.expect_reg(REG_EXQ_DATA + 16'(4 * i), word, $sformatf("EXQ_DATA word %0d", i));
    end
    kit.write(REG_EXQ_STATUS, 32'h0);
    kit.write(REG_IRQ_STATUS, 32'h0);
    kit.expect_reg(REG_EXQ_STATUS, status, "EXQ_STATUS after a write");
    kit.expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_EXQ, "IRQ_STATUS after a write");
    kit.expect_irq(1'b0, "raw record, interrupt disabled");
    kit.write(REG_IRQ_ENABLE, 32'h1 << IRQ_EXQ);
    kit.expect_irq_after_write(1'b1, "IRQ_ENABLE.EXQ set");
    kit.write(REG_IRQ_ENABLE, 32'h6);
    kit.expect_irq_after_write(1'b0, "IRQ_ENABLE.EXQ cleared");
    kit.write(REG_IRQ_ENABLE, 32'h7);
    kit.expect_irq_after_write(1'b1, "IRQ_ENABLE set again");
    kit.take_raw("raw record");
    kit.expect_irq_after_write(1'b0, "EXQ_POP of the only record");
    kit.expect_reg(REG_EXQ_STATUS, 0, "EXQ_STATUS after the pop");
    kit.expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after the pop");

    // Error log: a data digest error of an in-capsule data, which is not fatal
    kit.write(REG_IRQ_ENABLE, 32'h1 << IRQ_EXQ);
    env.capsule_cmd(2, cid, 200, 1'b1, bytes);
    env.stream(2, bytes);
    kit.poll_irq(32'h1 << IRQ_ERR, 20_000, status);
    check(status == (32'h1 << IRQ_ERR), $sformatf("IRQ_STATUS %h with an error logged", status));
    kit.check_poll(32'h1 << IRQ_EXQ, "error logged, its interrupt disabled");
    kit.expect_reg(REG_ERR_STATUS, 1, "ERR_STATUS with one entry");
    kit.expect_reg(REG_ERR_HEAD, {1'b1, 6'd0, 1'b0, 3'd0, 5'(ERR_DDGST), 6'd0, 10'd2},
                   "ERR_HEAD of a data digest error");
    kit.expect_reg(REG_ERR_TAG, 32'(cid), "ERR_TAG of a data digest error");
    kit.digest_errors(2, value);
    check(value == 32'h0001_0000, $sformatf(
          "DIGEST_ERRS of connection 2 reads %h, expected %h", value, 32'h0001_0000));
    addresses = '{REG_ERR_STATUS, REG_ERR_HEAD, REG_ERR_TAG, REG_DIGEST_ERRS};
    foreach (addresses[i]) begin
      kit.read(addresses[i], prior);
      kit.write(addresses[i], ~prior);
      kit.expect_reg(addresses[i], prior, $sformatf("register %h after a write", addresses[i]));
    end
    kit.write(REG_IRQ_ENABLE, 32'h1 << IRQ_ERR);
    kit.expect_irq_after_write(1'b1, "IRQ_ENABLE.ERR set");
    kit.take_error("data digest error");
    kit.expect_irq_after_write(1'b0, "ERR_POP of the only entry");
    kit.expect_reg(REG_ERR_STATUS, 0, "ERR_STATUS after the pop");

  endtask

  // ERR_OVERFLOW counts the reports lost to a full log, and a write clears it
  task overflow();
    int unsigned count = 70;
    int unsigned first = env.model.errors.size();
    bit [31:0] value;
    for (int unsigned i = 0; i < count; i++) begin
      byte unsigned bytes[$];
      env.capsule_cmd(2, 16'(16'h4000 + i), 8, 1'b1, bytes);
      env.stream(2, bytes);
    end
    kit.wait_records(2, 200_000, "capsules with bad digests");
    kit.expect_reg(REG_ERR_STATUS, 64, "ERR_STATUS with a full log");
    kit.expect_reg(REG_ERR_OVERFLOW, count - 64, "ERR_OVERFLOW");
    kit.digest_errors(2, value);
    check(value == 32'(count + 1) << 16, $sformatf(
          "DIGEST_ERRS of connection 2 reads %h, expected %h", value, 32'(count + 1) << 16));
    kit.write(REG_ERR_OVERFLOW, 32'd1);
    kit.expect_reg(REG_ERR_OVERFLOW, 0, "ERR_OVERFLOW after a write");

    // The reports that found the log full are the last ones
    for (int unsigned i = first + 64; i < env.model.errors.size(); i++)
      env.model.errors[i].reported = 1'b1;
  endtask

  // Fences: the fault FIFO and its interrupt, CONN_STATUS, and disables refused with reason 6
  task fences();
    ero_conn_mode mode;
    bit [31:0] status;
    bit [31:0] prior;
    bit [15:0] addresses[4];
    bit done;
    int unsigned waited;
    int unsigned spare = env.conns - 1;
    credit_t offer;

    // Reason 6: disable before the fence has completed, before the close and while reported
    mode = env.modes[1].copy();
    mode.enable = 1'b0;
    kit.commit(1, mode, 1'b1, REASON_DISABLE, "disable of a running connection");
    kit.fence(1);
    kit.wait_conn_status(1, 32'h15, 32'h1F, 20_000, "fence of connection 1", done);
    kit.commit(1, mode, 1'b1, REASON_DISABLE, "disable of a fenced connection not closed");
    kit.close(1);
    kit.wait_conn_status(1, 32'h1D, 32'h1F, 20_000, "close of connection 1", done);
    kit.commit(1, mode, 1'b1, REASON_DISABLE, "disable while the fault entry is unread");
    kit.pop_fault(1, ERR_FENCE_CMD, "fence of connection 1");
    kit.expect_conn_status(1, 32'h0D, "fault entry popped");
    kit.disable_conn(1, "disable of a fenced and closed connection");
    kit.expect_conn_status(1, 32'h0C, "disabled");
    kit.expect_reg(REG_GUAR_FREE, env.guar_pool() - env.guar_given, "GUAR_FREE after the disable");

    // Reason 9: disable while the grant of the enable waits on rxcr, reason 6 first while reported
    env.credit_sink.ready_percent = 0;
    env.wait_cycles(2);
    env.enable(spare, env.new_mode(ROLE_TARGET, 256, 0));
    waited = 0;
    while (!env.credit_vif.valid && waited < 200) begin
      env.wait_cycles(1);
      waited++;
    end
    offer = credit_t'(env.credit_vif.payload);
    check(env.credit_vif.valid && 32'(offer.conn) == spare, $sformatf(
          "no grant of connection %0d offered on rxcr after its enable (valid %0d, connection %0d)",
          spare,
          env.credit_vif.valid,
          offer.conn
          ));
    kit.fence(spare);
    kit.wait_conn_status(spare, 32'h15, 32'h1F, 20_000, "fence of the spare connection", done);
    kit.close(spare);
    kit.wait_conn_status(spare, 32'h1D, 32'h1F, 20_000, "close of the spare connection", done);
    mode = env.modes[spare].copy();
    mode.enable = 1'b0;
    kit.commit(spare, mode, 1'b1, REASON_DISABLE, "disable while reported and a grant waits");
    kit.pop_fault(spare, ERR_FENCE_CMD, "fence of the spare connection");
    kit.expect_conn_status(spare, 32'h0D, "fault entry of the spare connection popped");
    kit.commit(spare, mode, 1'b1, REASON_GRANT_WAIT, "disable while a grant waits on rxcr");
    kit.commit(spare, mode, 1'b1, REASON_GRANT_WAIT, "second disable while a grant waits on rxcr");
    check(env.credit.connection(spare).granted == 0,
          "the spare connection was granted with rxcr not ready");
    env.credit_sink.ready_percent = 100;
    waited = 0;
    while (env.credit.connection(
        spare
    ).granted == 0 && waited < 200) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.credit.connection(spare).granted != 0,
          "the waiting grant of the spare connection never left");
    kit.disable_conn(spare, "disable once the grant has left");
    kit.expect_conn_status(spare, 32'h0C, "spare connection disabled");
    kit.expect_reg(REG_GUAR_FREE, env.guar_pool() - env.guar_given, "GUAR_FREE after the disable");

    // Fault FIFO: a FENCE write, with its interrupt enabled ahead
    kit.write(REG_IRQ_ENABLE, 32'h1 << IRQ_FAULT);
    kit.wait_records(0, 50_000, "connection 0 ahead of its fence");
    kit.fence(0);
    kit.poll_irq(32'h1 << IRQ_FAULT, 20_000, status);
    check(status[IRQ_FAULT], $sformatf("IRQ_STATUS %h after a fence", status));
    kit.check_poll(32'h1 << IRQ_FAULT, "fence complete");
    kit.expect_reg(REG_FAULT_STATUS, 1, "FAULT_STATUS after a fence");
    kit.expect_conn_status(0, 32'h15, "fence of connection 0 complete");
    addresses = '{REG_FAULT_STATUS, REG_FAULT_HEAD, REG_CONN_STATUS, REG_IRQ_STATUS};
    foreach (addresses[i]) begin
      kit.read(addresses[i], prior);
      kit.write(addresses[i], ~prior);
      kit.expect_reg(addresses[i], prior, $sformatf("register %h after a write", addresses[i]));
    end
    kit.expect_irq(1'b1, "fault entry waiting");
    kit.pop_fault(0, ERR_FENCE_CMD, "fence of connection 0");
    kit.expect_irq_change(1'b0, kit.pop_request, kit.pop_response, "FAULT_POP of the only entry");
    kit.expect_conn_status(0, 32'h05, "fault entry of connection 0 popped");

    // Reason 8: ENABLE kept on a fenced connection
    mode = env.modes[0].copy();
    mode.weight = (mode.weight % 15) + 1;
    kit.commit(0, mode, 1'b1, REASON_FENCED, "commit keeping ENABLE on a fenced connection");

    // A second fence of the connection is ignored
    kit.write(REG_FENCE, 32'd0);
    env.wait_cycles(3000);
    kit.expect_reg(REG_FAULT_STATUS, 0, "FENCE of a fenced connection");
    kit.expect_conn_status(0, 32'h05, "FENCE of a fenced connection");
    kit.write(REG_IRQ_ENABLE, 0);
  endtask

  task body();
    super.body();
    kit.start_watch();
    env.reset_in_traffic(200, 20);
    env.wait_init();

    // Capsule latency is measured by the latency tests
    env.cap_backpressured = 1'b1;
    kit.quiet();
    kit.phase("reset values");
    reset_values();
    kit.phase("writable and read-only bits");
    read_write();
    kit.phase("write-only registers");
    write_only();
    kit.phase("unmapped addresses");
    unmapped();
    kit.phase("MODE_CONN");
    mode_conn();
    kit.phase("refusals");
    refusals();
    kit.phase("exception queue, error log and interrupt");
    irq_and_queues();
    kit.phase("error log overflow");
    overflow();
    env.poll_once();
    env.wait_cycles(200);
    env.poll_once();
    kit.phase("fences");
    fences();
    kit.resume();
    env.wait_settled(100_000);
  endtask
endclass

// REGISTER HEADER
// The register header, compiled into a table of names, addresses, field masks and reset values,
// against the register map of the specification and against the design through AXI4-Lite.
class ero_test_reg_header extends ero_test;
  ero_ctl_kit kit;

  function new(ero_env env);
    super.new(env);
    kit = new(env);
  endfunction

  // A table column: a hexadecimal word, or a dash where the header gives none
  local function bit column(string text, output bit [31:0] value);
    value = '0;
    if (text == "-") return 1'b0;
    if (text.len() > 2 && text.substr(0, 1) == "0x") text = text.substr(2, text.len() - 1);
    value = text.atohex();
    return 1'b1;
  endfunction

  local function string access_name(ero_reg_access_e access);
    case (access)
      ACCESS_RO: return "RO";
      ACCESS_RW: return "RW";
      ACCESS_WO: return "WO";
      ACCESS_CMD: return "CMD";
      default: return "CLEAR";
    endcase
  endfunction

  // One register of the table against the design
  task check_register(string name, bit [15:0] address, string access, bit has_fields,
                      bit [31:0] fields, bit has_reset, bit [31:0] reset, bit has_range,
                      bit [31:0] low, bit [31:0] high);
    bit [31:0] value;
    bit [31:0] prior;
    bit [31:0] stored = (name == "MODE_CONN") ? fields & 32'(env.conns - 1) : fields;

    kit.read(address, value);
    if (has_reset)
      check(value == reset, $sformatf(
            "%s (%h) reads %h after reset, the header says %h", name, address, value, reset));
    if (has_fields && access != "WO")
      check((value & ~fields) == 0, $sformatf(
            "%s (%h) reads %h, bits %h lie outside the header's fields %h",
            name,
            address,
            value,
            value & ~fields,
            fields
            ));
    case (access)
      "RO": begin
        prior = value;
        kit.write(address, ~prior);
        kit.expect_reg(address, prior, $sformatf("%s after a write", name));
      end
      "RW": begin
        // A register with a range is written only inside it
        if (has_fields && !has_range) begin
          kit.write(address, 32'hFFFF_FFFF);
          kit.expect_reg(address, stored, $sformatf("%s written with ones", name));
          kit.write(address, 32'h0);
          kit.expect_reg(address, 32'h0, $sformatf("%s written with zeros", name));
        end
        if (has_range) begin
          kit.write(address, low);
          kit.expect_reg(address, low, $sformatf("%s written with its lowest value", name));
          kit.write(address, high);
          kit.expect_reg(address, high, $sformatf("%s written with its highest value", name));
        end
        if (has_reset) kit.write(address, reset);
      end
      "WO":
      check(value == 0, $sformatf("%s (%h) reads %h, a write-only register", name, address, value));
      "CLEAR": begin
        kit.write(address, 32'h1);
        kit.expect_reg(address, 0, $sformatf("%s after a write", name));
      end
      default: ;
    endcase
  endtask

  task body();
    string path;
    string text;
    int file;
    int lines = 0;
    bit seen[bit [15:0]];

    env.cap_backpressured = 1'b1;
    kit.quiet();
    if (!$value$plusargs("regs_table=%s", path)) begin
      env.fail("no register table given (+regs_table=PATH)");
      return;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      env.fail($sformatf("register table %s cannot be read", path));
      return;
    end

    while ($fgets(
        text, file
    ) > 0) begin
      string name;
      string address_text;
      string access;
      string columns[4];
      bit [31:0] values[4];
      bit present[4];
      bit [31:0] address;
      ero_reg_spec spec;
      int count;

      if (text.len() == 0 || text.substr(0, 0) == "#" || text == "\n") continue;
      count = $sscanf(
          text,
          "%s %s %s %s %s %s %s",
          name,
          address_text,
          access,
          columns[0],
          columns[1],
          columns[2],
          columns[3]
      );
      if (count != 7) begin
        env.fail($sformatf("register table line not understood: %s", text));
        continue;
      end
      void'(column(address_text, address));
      foreach (columns[k]) present[k] = column(columns[k], values[k]);
      lines++;

      // Against the specification's map
      spec = kit.map.find(16'(address));
      if (spec == null) begin
        env.fail($sformatf(
                 "the header puts %s at %h, where the specification has no register", name, address
                 ));
        continue;
      end
      seen[16'(address)] = 1'b1;
      check(spec.name == name && access_name(spec.access) == access, $sformatf(
            "the header has %s (%s) at %h, the specification %s (%s)",
            name,
            access,
            address,
            spec.name,
            access_name(
                spec.access
            )
            ));
      check(present[0] || spec.fields == 0, $sformatf("the header gives no field mask for %s", name
            ));
      check(!present[0] || values[0] == spec.fields || name == "MODE_CONN" || access == "WO",
            $sformatf(
            "the header's fields of %s are %h, the specification's %h", name, values[0], spec.fields
            ));

      // Against the design
      check_register(name, 16'(address), access, present[0], values[0], present[1], values[1],
                     present[2], values[2], values[3]);
    end
    $fclose(file);
    $display("ctl: %0d registers in %s", lines, path);
    foreach (kit.map.regs[i])
      check(seen.exists(kit.map.regs[i].address), $sformatf(
            "the header has no %s (%h)", kit.map.regs[i].name, kit.map.regs[i].address));
    kit.resume();
  endtask
endclass

// RESETS
// After the reset test's own rounds: a reset alone, then resets that land while ports are busy
// (rx and tx in a segment, wr in a request, cap and rxcr valid and not taken, txcr valid, AXI
// writes and reads outstanding, an AXI4-Lite access on its way). After each, every port is
// offered a transfer in the first cycle, none moves before the init sweep has ended, and fresh
// traffic must pass.
class ero_test_reset_ports extends ero_test_reset;
  ero_ctl_kit kit;
  ero_tx_test tx_kit;
  string busy_names[$];
  bit landed[string];  // busy ports seen at the edge a reset began
  longint unsigned sweep_length;  // edges from reset's end to the last STATUS read of 0
  bit lite_running;
  bit enabled;  // connections enabled since the last reset

  // Port activity after the last reset
  longint unsigned released;  // first edge out of reset
  longint unsigned first_move;
  string first_port;
  bit watching;
  int unsigned aw_taken;
  int unsigned w_taken;
  int unsigned b_seen;
  int unsigned ar_taken;
  int unsigned r_seen;
  longint unsigned rx_taken;  // edge at which the first-cycle rx beat was taken
  longint unsigned wr_taken;
  longint unsigned txcr_taken;

  // Transfers in progress, followed at every edge
  bit rx_open;
  bit tx_open;
  bit wr_open;

  function new(ero_env env);
    super.new(env);
    kit = new(env);
    tx_kit = new(env);
    watchdog = 3_000_000;
    busy_names = '{
        "rx segment",
        "tx segment",
        "wr request",
        "cap valid",
        "rxcr valid",
        "txcr valid",
        "AXI writes",
        "AXI reads",
        "AXI4-Lite access"
    };
  endfunction

  // TRANSFERS IN PROGRESS
  task follow();
    forever begin
      @(posedge env.rx_vif.clk);
      if (!env.rx_vif.rst_n) begin
        rx_open = 1'b0;
        tx_open = 1'b0;
        wr_open = 1'b0;
        continue;
      end
      if (env.rx_vif.tvalid && env.rx_vif.tready) rx_open = !env.rx_vif.tlast;
      if (env.tx_vif.tvalid && env.tx_vif.tready) tx_open = !env.tx_vif.tlast;
      if (env.wr_vif.tvalid && env.wr_vif.tready) wr_open = !env.wr_vif.tlast;
    end
  endtask

  // Every ready and valid that the engine drives is low while i_rst_n is low
  task quiet_in_reset();
    forever begin
      string high[$];
      @(negedge env.rx_vif.clk);
      if (env.rx_vif.rst_n) continue;
      if (env.rx_vif.tready) high.push_back("rx tready");
      if (env.tx_vif.tvalid) high.push_back("tx tvalid");
      if (env.wr_vif.tready) high.push_back("wr tready");
      if (env.cap_vif.tvalid) high.push_back("cap tvalid");
      if (env.credit_vif.valid) high.push_back("rxcr valid");
      if (env.window_vif.ready) high.push_back("txcr ready");
      if (env.axi_vif.awvalid) high.push_back("AWVALID");
      if (env.axi_vif.wvalid) high.push_back("WVALID");
      if (env.axi_vif.bready) high.push_back("BREADY");
      if (env.axi_vif.arvalid) high.push_back("ARVALID");
      if (env.axi_vif.rready) high.push_back("RREADY");
      if (env.axil_vif.awready) high.push_back("AXI4-Lite AWREADY");
      if (env.axil_vif.wready) high.push_back("AXI4-Lite WREADY");
      if (env.axil_vif.bvalid) high.push_back("AXI4-Lite BVALID");
      if (env.axil_vif.arready) high.push_back("AXI4-Lite ARREADY");
      if (env.axil_vif.rvalid) high.push_back("AXI4-Lite RVALID");
      foreach (high[i]) env.fail($sformatf("%s high in reset at cycle %0d", high[i], env.cycle));
    end
  endtask

  function void busy_now(ref bit busy[string]);
    busy.delete();
    busy["rx segment"] = rx_open;
    busy["tx segment"] = tx_open;
    busy["wr request"] = wr_open;
    busy["cap valid"] = env.cap_vif.tvalid && !env.cap_vif.tready;
    busy["rxcr valid"] = env.credit_vif.valid && !env.credit_vif.ready;
    busy["txcr valid"] = env.window_vif.valid;
    busy["AXI writes"] = env.memory_port.outstanding_writes() != 0;
    busy["AXI reads"] = env.memory_port.outstanding_reads() != 0;
    busy["AXI4-Lite access"] = lite_running && (env.axil_vif.awvalid || env.axil_vif.wvalid
        || env.axil_vif.arvalid || env.axil_vif.bready || env.axil_vif.rready);
  endfunction

  // AXI4-Lite accesses that a reset may cut; they bypass the register driver, which counts an
  // access without response as an error
  task lite_traffic();
    bit [31:0] value;
    bit [ 1:0] resp;
    lite_running = 1'b1;
    while (lite_running && !env.reset_hold) begin
      if (env.rng.chance(50)) env.lite.read(REG_ERR_STATUS, value, resp);
      else env.lite.write(REG_QUANTUM, QUANTUM_RESET, resp);
      if (!env.lite.aborted && resp != 2'b00)
        env.fail($sformatf("AXI4-Lite access in traffic answered %0d", resp));
    end
  endtask

  // WATCH AFTER RESET
  task watch();
    first_move = 0;
    aw_taken = 0;
    w_taken = 0;
    b_seen = 0;
    ar_taken = 0;
    r_seen = 0;
    rx_taken = 0;
    wr_taken = 0;
    txcr_taken = 0;
    watching = 1'b1;
    while (watching) begin
      longint unsigned edge_now;
      @(posedge env.rx_vif.clk);
      edge_now = kit.next_edge();
      if (!env.rx_vif.rst_n) continue;
      if (first_move == 0 && (env.rx_vif.tready || env.wr_vif.tready || env.window_vif.ready
          || env.cap_vif.tvalid || env.credit_vif.valid || env.tx_vif.tvalid
          || env.axi_vif.awvalid || env.axi_vif.arvalid || env.axi_vif.wvalid)) begin
        first_move = edge_now;
        first_port = $sformatf(
            "rx ready %0d, wr ready %0d, txcr ready %0d, cap valid %0d, rxcr valid %0d, tx valid %0d, aw %0d, ar %0d, w %0d",
            env.rx_vif.tready,
            env.wr_vif.tready,
            env.window_vif.ready,
            env.cap_vif.tvalid,
            env.credit_vif.valid,
            env.tx_vif.tvalid,
            env.axi_vif.awvalid,
            env.axi_vif.arvalid,
            env.axi_vif.wvalid
        );
      end
      if (rx_taken == 0 && env.rx_vif.tvalid && env.rx_vif.tready) rx_taken = edge_now;
      if (wr_taken == 0 && env.wr_vif.tvalid && env.wr_vif.tready) wr_taken = edge_now;
      if (txcr_taken == 0 && env.window_vif.valid && env.window_vif.ready) txcr_taken = edge_now;

      // No response without its request, so none survives the reset
      if (env.axil_vif.awvalid && env.axil_vif.awready) aw_taken++;
      if (env.axil_vif.wvalid && env.axil_vif.wready) w_taken++;
      if (env.axil_vif.arvalid && env.axil_vif.arready) ar_taken++;
      if (env.axil_vif.bvalid && (b_seen >= aw_taken || b_seen >= w_taken))
        env.fail($sformatf(
                 "AXI4-Lite write response at edge %0d with no write taken since reset", edge_now));
      if (env.axil_vif.bvalid && env.axil_vif.bready) b_seen++;
      if (env.axil_vif.rvalid && r_seen >= ar_taken)
        env.fail($sformatf(
                 "AXI4-Lite read response at edge %0d with no read taken since reset", edge_now));
      if (env.axil_vif.rvalid && env.axil_vif.rready) r_seen++;
    end
  endtask

  // Offers on rx, wr and txcr that wait from the first cycle after reset: a lone close beat, a
  // request of a disabled connection and a credit of one
  function void first_cycle_offers();
    ero_beat beat = new();
    credit_t word;
    beat.keep = '0;
    beat.last = 1'b1;
    beat.user = env.layout.pack(0, 1'b1);
    env.rx_source.push(beat);
    void'(env.plain_request(env.conns - 1));
    word.conn  = CONN_ID_W'(env.conns - 1);
    word.bytes = CREDIT_W'(64);
    env.window_source.push(word);
  endfunction

  // First AXI4-Lite access: ID, which answers at once; DIGEST_ERRS, backed by RAM and held until
  // the sweep has ended; or a load of the last connection's entry, which the sweep reaches last
  // and which must read as swept whenever the load runs
  task first_access(int unsigned kind);
    bit [31:0] value;
    bit [ 1:0] resp;
    bit [31:0] status;
    case (kind)
      0: begin
        env.lite.read(REG_ID, value, resp);
        check(resp == 0 && value == ID_VALUE, $sformatf(
              "ID read in the first cycle after reset: %h, response %0d", value, resp));
        check(env.lite.request_cycle <= released + 1, $sformatf(
              "ID read offered at edge %0d was taken at edge %0d", released, env.lite.request_cycle
              ));
        check(env.lite.response_cycle <= released + 8, $sformatf(
              "ID read in the first cycle after reset answered %0d edges later",
              env.lite.response_cycle - released
              ));
      end
      1: begin
        env.lite.read(REG_DIGEST_ERRS, value, resp);
        check(resp == 0 && value == 0, $sformatf(
              "DIGEST_ERRS read in the first cycle after reset: %h, response %0d", value, resp));
        check(sweep_length == 0 || env.lite.response_cycle > released + sweep_length, $sformatf(
              "DIGEST_ERRS read answered %0d edges after reset, the sweep runs at least %0d",
              env.lite.response_cycle - released,
              sweep_length
              ));
        kit.read(REG_STATUS, status);
        check(status == 1, $sformatf("STATUS %h after a held DIGEST_ERRS read", status));
      end
      default: begin
        ero_mode_words words = new();
        ero_mode_words zero = new();
        env.lite.write(REG_MODE_CONN, 32'(env.conns - 1), resp);
        env.lite.write(REG_MODE_CMD, MODE_CMD_LOAD, resp);
        check(resp == 0, $sformatf(
              "MODE_CMD load in the first cycles after reset: response %0d", resp));
        do kit.read(REG_MODE_CMD, status); while (status[0]);
        check(status == 0, $sformatf("load in the first cycles after reset: MODE_CMD %h", status));
        env.firmware.read_staged(words);
        check(zero.diff(words) == "", $sformatf(
              "load of connection %0d in the first cycles after reset:%s",
              env.conns - 1,
              zero.diff(
                  words
              )
              ));
      end
    endcase
  endtask

  // One reset, entered at once when hold is set, with the first-cycle offers and checks
  task reset_once(int unsigned kind, string what);
    bit [31:0] status;
    longint unsigned last_zero = 0;
    int unsigned polls = 0;

    fork
      begin
        // The reset's last edge is the one ahead; the engine runs from the edge after it
        @(posedge env.rx_vif.rst_n);
        released = kit.next_edge() + 1;
        first_cycle_offers();
        fork
          watch();
        join_none
        first_access(kind);
      end
      env.reset_in_traffic(0, 20);
    join

    // STATUS until the sweep has ended
    status = '0;
    while (!status[0] && polls < env.contexts + 5000) begin
      kit.read(REG_STATUS, status);
      if (!status[0]) last_zero = env.lite.request_cycle;
      polls++;
    end
    check(status[0], $sformatf("%s: STATUS.INIT_DONE never set", what));
    if (kind == 0 && last_zero != 0) sweep_length = last_zero - released;
    env.wait_cycles(100);
    watching = 1'b0;
    env.polling = 1'b1;
    if (env.start_cycle == 0) env.start_cycle = env.cycle;

    $display(
        "ctl: cycle %0d %s: out of reset at edge %0d, STATUS 0 up to edge %0d, first move %0d, offers taken rx %0d wr %0d txcr %0d",
        env.cycle, what, released, last_zero, first_move, rx_taken, wr_taken, txcr_taken);
    check(first_move == 0 || first_move > released + sweep_length, $sformatf(
          "%s: a port moved at edge %0d (%s), %0d edges after reset, the sweep runs at least %0d",
          what,
          first_move,
          first_port,
          first_move - released,
          sweep_length
          ));
    check(first_move == 0 || first_move > last_zero, $sformatf(
          "%s: a port moved at edge %0d (%s), a STATUS read taken at edge %0d still saw the sweep",
          what,
          first_move,
          first_port,
          last_zero
          ));
    check(rx_taken != 0 && wr_taken != 0 && txcr_taken != 0, $sformatf(
          "%s: offers from the first cycle taken at edges rx %0d, wr %0d, txcr %0d (reset ended %0d)",
          what,
          rx_taken,
          wr_taken,
          txcr_taken,
          released
          ));
    check(rx_taken > last_zero && wr_taken > last_zero && txcr_taken > last_zero, $sformatf(
          "%s: offers taken at edges rx %0d, wr %0d, txcr %0d, before the sweep ended (%0d)",
          what,
          rx_taken,
          wr_taken,
          txcr_taken,
          last_zero
          ));
    env.wait_settled(20_000);
  endtask

  // TRAFFIC
  // Reads, capsules and R2Ts on every connection, enabling them where the last reset left them
  // disabled; transmit requests get no checks, because a reset will cut them
  task traffic(int unsigned count, bit transmit);
    int unsigned share = env.fair_share(count);
    for (int unsigned conn = 0; conn < count && !enabled; conn++) begin
      role_e role = (conn % 2 == 1) ? ROLE_TARGET : ROLE_INITIATOR;
      env.enable(conn, env.new_mode(role, share, 0));
      greet(conn);
    end
    enabled = 1'b1;
    for (int unsigned conn = 0; conn < count; conn++) begin
      if (env.modes[conn].role == ROLE_INITIATOR) begin
        void'(env.read_command(conn, 16384, 4096, 2, 1, 1'b0, 1'b0));
        void'(env.read_command(conn, 9000, 1448, 1, 0, 1'b1, 1'b0));
      end else begin
        byte unsigned bytes[$];
        bit [15:0] cid = 16'(env.rng.next32());
        env.capsule_cmd(conn, cid, 700, 1'b0, bytes);
        env.stream(conn, bytes);
        void'(env.r2t_command(conn, cid, 0, 12000, 4096, 2, 1, 1'b0));
      end
    end
    if (!transmit) return;
    for (int unsigned conn = 1; conn < count; conn += 2) begin
      ero_work_request request = env.new_request(WR_C2H_DATA, conn);
      request.data_len = 6000;
      request.pay_addr = env.host_alloc(6000);
      void'(env.send(request));
      env.window_source.push({CONN_ID_W'(conn), CREDIT_W'(20000)});
    end
  endtask

  // Bytes each connection sent on tx since the last call
  function void take_tx(ref longint unsigned sent[int unsigned]);
    while (env.tx_sink.received.size() != 0) begin
      ero_beat  beat = env.tx_sink.received.pop_front();
      rx_user_t user = rx_user_t'(beat.user[RX_USER_BITS-1:0]);
      if (!sent.exists(32'(user.conn))) sent[32'(user.conn)] = 0;
      sent[32'(user.conn)] += 64'(beat.byte_count());
    end
  endfunction

  // Fresh traffic after a reset: every connection enabled again, a read or a capsule each on
  // rx and a response each on tx, all of which must pass
  task fresh_traffic(int unsigned count, string what);
    longint unsigned sent[int unsigned];
    int unsigned waited = 0;
    bit all;
    traffic_light(count);
    do begin
      env.wait_cycles(10);
      waited += 10;
      take_tx(sent);
      all = 1'b1;
      for (int unsigned conn = 0; conn < count; conn++)
      if (!sent.exists(conn) || sent[conn] < 24) all = 1'b0;
    end while (!all && waited < 50_000);
    for (int unsigned conn = 0; conn < count; conn++)
      check(sent.exists(conn) && sent[conn] >= 24, $sformatf(
            "%s: connection %0d sent %0d bytes on tx after reset, expected a CapsuleResp",
            what,
            conn,
            sent.exists(
                conn
            ) ? sent[conn] : 0
            ));
    env.wait_settled(100_000);
    env.tx_sink.beats_received = 0;
  endtask

  task traffic_light(int unsigned count);
    int unsigned share = env.fair_share(count);
    for (int unsigned conn = 0; conn < count; conn++) begin
      role_e role = (conn % 2 == 1) ? ROLE_TARGET : ROLE_INITIATOR;
      ero_work_request request = env.new_request(WR_CAPSULE_RESP, conn);
      byte unsigned bytes[$];
      env.enable(conn, env.new_mode(role, share, 0));
      if (role == ROLE_INITIATOR) void'(env.read_command(conn, 3000, 1448, 1, 0, 1'b1, 1'b0));
      else begin
        env.capsule_cmd(conn, 16'(env.rng.next32()), 300, 1'b0, bytes);
        env.stream(conn, bytes);
      end
      void'(env.send(request));
      env.window_source.push({CONN_ID_W'(conn), CREDIT_W'(4096)});
    end
    enabled = 1'b1;
  endtask

  // Waits for the busy port and resets at that edge; a wait that runs out resets anyway
  task land(string target, int unsigned limit);
    bit busy[string];
    int unsigned waited = 0;
    kit.quiet();
    fork
      lite_traffic();
    join_none
    do begin
      @(posedge env.rx_vif.clk);
      busy_now(busy);
      waited++;
    end while (!busy[target] && waited < limit);
    env.reset_hold = 1'b1;
    lite_running   = 1'b0;
    foreach (busy[name]) if (busy[name]) landed[name] = 1'b1;
    $display("ctl: cycle %0d reset aimed at %s:%s", env.cycle, target, describe(busy));
  endtask

  function string describe(bit busy[string]);
    string text = "";
    foreach (busy[name]) if (busy[name]) text = {text, " ", name};
    return text;
  endfunction

  task body();
    int unsigned count = reduced() ? env.conns : 16;
    int unsigned attempt = 0;

    super.body();
    env.cap_backpressured = 1'b1;
    kit.start_watch();
    fork
      follow();
      quiet_in_reset();
    join_none

    // A reset alone, once with each first access
    for (int unsigned kind = 0; kind < 3; kind++) begin
      kit.quiet();
      env.reset_hold = 1'b1;
      reset_once(kind, $sformatf("reset alone, first access %0d", kind));
    end

    // Resets aimed at each busy port in turn
    foreach (busy_names[i]) begin
      if (landed.exists(busy_names[i])) continue;
      env.backpressure(3);
      env.tx_sink.ready_percent = 30;
      env.wr_source.gap_percent = 60;
      traffic(count, 1'b1);
      env.wait_cycles(env.rng.range(300, 1500));
      if (busy_names[i] == "cap valid") env.cap_sink.hold_cycles = 2000;
      if (busy_names[i] == "wr request")
        for (int unsigned n = 0; n < 16; n++) void'(env.plain_request(n % count));
      if (busy_names[i] == "rxcr valid") env.credit_sink.ready_percent = 0;
      if (busy_names[i] == "txcr valid")
        for (int unsigned conn = 0; conn < count; conn++)
        env.window_source.push({CONN_ID_W'(conn), CREDIT_W'(1)});
      land(busy_names[i], 20_000);
      env.cap_sink.hold_cycles = 0;
      env.backpressure(0);
      env.tx_sink.ready_percent = 100;
      env.tx_sink.received.delete();
      env.tx_sink.beats_received = 0;
      enabled = 1'b0;
      reset_once(attempt % 3, $sformatf("reset aimed at %s", busy_names[i]));
      fresh_traffic(count, $sformatf("reset aimed at %s", busy_names[i]));
      attempt++;
    end
    foreach (busy_names[i])
      check(landed.exists(busy_names[i]), $sformatf("no reset landed with %s", busy_names[i]));

    // Fresh traffic in both directions with every check on
    kit.quiet();
    env.reset_hold = 1'b1;
    enabled = 1'b0;
    reset_once(0, "reset ahead of the last round");

    // The transmit checks count txcr credits from here
    env.window_source.sent = 0;
    tx_kit.attach();
    env.backpressure(1);
    for (int unsigned conn = 0; conn < count; conn++) begin
      env.enable(conn, env.new_mode(
                 (conn % 2 == 1) ? ROLE_TARGET : ROLE_INITIATOR, env.fair_share(count), 0));
      void'(tx_kit.tx.window(conn));
      greet(conn);
    end
    for (int unsigned conn = 0; conn < count; conn++) repeat (3) void'(tx_kit.any(conn, 1'b0));
    tx_kit.tx.wait_sent(300_000);
    env.wait_settled(300_000);
  endtask
endclass

// FIRMWARE BRING-UP
// Two connections brought up as firmware does it, one in each role: enabled with digests off,
// connection setup through the exception queue on its interrupt and the answer sent raw, the
// modes committed with digests and alignment, commands and data both ways, a termination
// request, then FENCE, the close flag, the fault entry, the disable and a second enable.
class ero_test_fw_bringup extends ero_test;
  ero_ctl_kit kit;
  ero_tx_test tx_kit;

  function new(ero_env env);
    super.new(env);
    kit = new(env);
    tx_kit = new(env);
    watchdog = 2_000_000;
  endfunction

  function ero_conn_mode plain_mode(role_e role, int unsigned share);
    ero_conn_mode mode = env.new_mode(role, share, share);
    mode.hdgst  = 1'b0;
    mode.ddgst  = 1'b0;
    mode.rx_pda = 5'd0;
    mode.tx_pda = 5'd0;
    return mode;
  endfunction

  task enable(int unsigned conn, ero_conn_mode mode);
    env.enable(conn, mode);
    void'(tx_kit.tx.window(conn));
    kit.expect_conn_status(conn, 32'h1, $sformatf("enable of connection %0d", conn));
  endtask

  // Waits for o_irq, then for the record the interrupt announces, and reads it as firmware does
  task exception(int unsigned conn, byte unsigned pdu_type, string what);
    bit [31:0] status;
    int unsigned waited = 0;
    int unsigned length;
    ero_cap_record expected;
    ero_rx_connection_model state;
    while (!kit.irq() && waited < 20_000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(kit.irq(), $sformatf("%s: no interrupt after %0d cycles", what, waited));
    kit.expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_EXQ, $sformatf("%s: IRQ_STATUS", what));
    kit.read(REG_EXQ_STATUS, status);
    if (env.model.connection(conn).raw_records.size() == 0) begin
      env.fail($sformatf("%s: the model holds no raw record of connection %0d", what, conn));
      return;
    end
    state = env.model.connection(conn);
    expected = state.raw_records[0];
    length = expected.bytes.size();
    check(status == {1'b1, 5'd1, 1'b0, 9'(length), 6'd0, 10'(conn)}, $sformatf(
          "%s: EXQ_STATUS %h, expected one record of %0d bytes of connection %0d",
          what,
          status,
          expected.bytes.size(),
          conn
          ));
    check(expected.bytes[1] == pdu_type, $sformatf(
          "%s: the model's record is of type %h", what, expected.bytes[1]));
    kit.take_raw(what);
    kit.expect_irq_after_write(1'b0, $sformatf("%s: EXQ_POP", what));
  endtask

  // Connection setup PDU as firmware sends it raw
  function ero_tx_item ic_raw(int unsigned conn, byte unsigned pdu_type, ero_conn_mode next);
    ero_work_request request = tx_kit.request(WR_RAW, conn);
    ero_pdu pdu = new(pdu_type);
    pdu.pfv = 16'd0;
    pdu.pda = 8'(next.rx_pda);
    pdu.digest_options = {6'd0, 1'(next.ddgst), 1'(next.hdgst)};
    pdu.max_value = (pdu_type == PDU_IC_RESP) ? next.maxh2c : 32'd0;
    pdu.encode(request.raw_header);
    return tx_kit.tx.send(request);
  endfunction

  task wait_sent(ero_tx_item item);
    int unsigned waited = 0;
    while ((!item.done || (item.item.stored && !item.expected.sent)) && waited < 100_000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(item.done && item.item.stored && item.expected.sent, $sformatf(
          "%s not sent after %0d cycles", item.item.request.describe(), waited));
  endtask

  task commit_modes(int unsigned conn, ero_conn_mode mode);
    kit.commit(conn, mode, 1'b0, 0, $sformatf("mode commit of connection %0d", conn));
    env.modes[conn] = mode.copy();
    env.model.modes[conn] = mode.copy();
  endtask

  // Commands and data both ways on a target and an initiator connection
  task traffic(int unsigned target, int unsigned host);
    ero_tx_item item;
    byte unsigned bytes[$];
    bit [15:0] cid = 16'(env.rng.next32());
    int tag;

    // Target: a write command with data in the capsule, an R2T and its H2CData, the response
    // and read data back
    env.capsule_cmd(target, cid, 1000, 1'b0, bytes);
    env.stream(target, bytes);
    tag = env.take_tag();
    item = tx_kit.r2t(target, cid, 0, 9000, tag);
    item.item.follow_conn = target;
    env.data_pdus(target, PDU_H2C_DATA, cid, 16'(tag), 0, 9000, 4096, 1'b0, 1'b0, item.item.follow);
    void'(tx_kit.capsule_resp(target, int'(cid)));
    void'(tx_kit.data(WR_C2H_DATA, target, 6000, cid, 16'h0, 0, 1'b1, 1'b1));

    // Initiator: a read command whose data and response come back, a write command with data,
    // and H2CData
    tag = env.take_tag();
    item = tx_kit.read_cmd(host, 7000, tag);
    item.item.follow_conn = host;
    env.data_pdus(host, PDU_C2H_DATA, 16'(tag), 16'h0, 0, 7000, 1448, 1'b0, 1'b0, item.item.follow);
    env.capsule_resp(host, 16'(tag), item.item.follow);
    void'(tx_kit.capsule_cmd(host, 2000));
    void'(tx_kit.data(
        WR_H2C_DATA, host, 10000, 16'(env.rng.next32()), 16'(env.rng.next32()), 0, 1'b1, 1'b0
    ));
    tx_kit.tx.wait_sent(200_000);
    kit.wait_records(target, 100_000, "target traffic");
    kit.wait_records(host, 100_000, "initiator traffic");
  endtask

  task body();
    int unsigned target = 0;
    int unsigned host = 1;
    int unsigned share = env.fair_share(reduced() ? env.conns : 16);
    ero_conn_mode target_mode;
    ero_conn_mode host_mode;
    ero_conn_mode mode;
    byte unsigned bytes[$];
    bit [31:0] value;
    bit done;

    tx_kit.attach();
    env.cap_backpressured = 1'b1;
    kit.start_watch();
    kit.quiet();
    kit.write(REG_IRQ_ENABLE, 32'h7);

    // Enable with digests off
    enable(target, plain_mode(ROLE_TARGET, share));
    enable(host, plain_mode(ROLE_INITIATOR, share));
    target_mode = env.modes[target].copy();
    target_mode.hdgst = 1'b1;
    target_mode.ddgst = 1'b1;
    target_mode.rx_pda = 5'd3;
    target_mode.tx_pda = 5'd7;
    target_mode.maxh2c = 8192;
    host_mode = env.modes[host].copy();
    host_mode.hdgst = 1'b1;
    host_mode.ddgst = 1'b1;
    host_mode.rx_pda = 5'd7;
    host_mode.tx_pda = 5'd3;
    host_mode.maxh2c = 8192;

    // The host sends its ICReq raw; the peer's ICReq reaches the target's exception queue
    kit.phase("connection setup");
    wait_sent(ic_raw(host, PDU_IC_REQ, host_mode));
    env.raw_pdu(target, PDU_IC_REQ, bytes);
    env.stream(target, bytes);
    exception(target, PDU_IC_REQ, "ICReq of the target connection");
    wait_sent(ic_raw(target, PDU_IC_RESP, target_mode));
    bytes.delete();
    env.raw_pdu(host, PDU_IC_RESP, bytes);
    env.stream(host, bytes);
    exception(host, PDU_IC_RESP, "ICResp of the initiator connection");

    // Digests and alignment on, then traffic both ways
    kit.phase("modes committed");
    commit_modes(target, target_mode);
    commit_modes(host, host_mode);
    traffic(target, host);

    // Termination requests
    kit.phase("termination requests");
    bytes.delete();
    env.raw_pdu(target, PDU_H2C_TERM_REQ, bytes);
    env.stream(target, bytes);
    exception(target, PDU_H2C_TERM_REQ, "H2CTermReq");
    bytes.delete();
    env.raw_pdu(host, PDU_C2H_TERM_REQ, bytes);
    env.stream(host, bytes);
    exception(host, PDU_C2H_TERM_REQ, "C2HTermReq");

    // Fence, close, fault entry and disable of the target connection
    kit.phase("fence, close and disable");
    tx_kit.tx.close_window(target);
    while (!env.window_source.idle()) env.wait_cycles(1);
    env.wait_cycles(10);
    kit.fence(target);
    kit.wait_fault(20_000, "fence of the target connection", done);
    env.wait_cycles(2);
    kit.expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_FAULT, "fence complete: IRQ_STATUS");
    kit.expect_irq(1'b1, "fence complete");
    kit.expect_conn_status(target, 32'h15, "fence complete");
    mode = env.modes[target].copy();
    mode.enable = 1'b0;
    kit.commit(target, mode, 1'b1, REASON_DISABLE, "disable before the close");
    kit.close(target);
    kit.wait_conn_status(target, 32'h1D, 32'h1F, 20_000, "close after the fence", done);
    kit.commit(target, mode, 1'b1, REASON_DISABLE, "disable before the fault entry is read");
    kit.pop_fault(target, ERR_FENCE_CMD, "fence of the target connection");
    kit.expect_irq_change(1'b0, kit.pop_request, kit.pop_response, "FAULT_POP");
    kit.disable_conn(target, "disable of the target connection");
    kit.expect_conn_status(target, 32'h0C, "disabled");

    // A second enable starts afresh
    kit.phase("second enable");
    kit.fresh(target);
    enable(target, plain_mode(ROLE_TARGET, share));
    tx_kit.tx.open_window(target);
    kit.digest_errors(target, value);
    check(value == 0, $sformatf("DIGEST_ERRS of the target connection %h after its enable", value));
    bytes.delete();
    env.raw_pdu(target, PDU_IC_REQ, bytes);
    env.stream(target, bytes);
    exception(target, PDU_IC_REQ, "ICReq after the second enable");
    wait_sent(ic_raw(target, PDU_IC_RESP, env.modes[target]));
    bytes.delete();
    env.capsule_cmd(target, 16'(env.rng.next32()), 500, 1'b0, bytes);
    env.stream(target, bytes);
    void'(tx_kit.capsule_resp(target, 7));
    tx_kit.tx.wait_sent(100_000);
    kit.resume();
    env.wait_settled(100_000);
  endtask
endclass

// ICREQ BURST
// Connection setup and other raw PDUs arrive on many connections at once, more than the
// exception queue holds, and firmware reads the queue slowly. Only the connections with raw
// records waiting are held: the others' reads and capsules finish meanwhile, nothing faults,
// and every raw record arrives whole and in order.
class ero_test_icreq_burst extends ero_test;
  ero_ctl_kit kit;
  int unsigned raw_conns[$];
  int unsigned data_conns[$];
  int unsigned read_period;
  longint unsigned raws_read;
  bit reading;

  function new(ero_env env);
    super.new(env);
    kit = new(env);
    watchdog = 3_000_000;
  endfunction

  function int unsigned raws_waiting();
    int unsigned count = 0;
    foreach (raw_conns[i]) count += env.model.connection(raw_conns[i]).raw_records.size();
    return count;
  endfunction

  // Firmware that takes one record at a time, with a long pause between
  task slow_reader();
    bit [31:0] status;
    reading = 1'b1;
    while (reading) begin
      env.wait_cycles(read_period);
      kit.read(REG_EXQ_STATUS, status);
      check(status[30:26] <= 16, $sformatf("EXQ_STATUS %h counts more than 16 records", status));
      if (!status[31]) continue;
      kit.take_raw("slow firmware");
      raws_read++;
    end
  endtask

  task body();
    int unsigned raw_count = reduced() ? env.conns / 2 : 48;
    int unsigned data_count = reduced() ? env.conns - raw_count : 16;
    int unsigned per_conn = reduced() ? 12 : 2;
    int unsigned share = env.fair_share(raw_count + data_count);
    int unsigned total = raw_count * per_conn;
    longint unsigned data_done;
    int unsigned waiting_at_done;
    bit [31:0] value;

    read_period = reduced() ? 1200 : 800;
    env.cap_backpressured = 1'b1;
    for (int unsigned conn = 0; conn < raw_count + data_count; conn++) begin
      role_e role = (conn % 2 == 0) ? ROLE_TARGET : ROLE_INITIATOR;
      env.enable(conn, env.new_mode(role, share, share));
      if (conn < raw_count) raw_conns.push_back(conn);
      else data_conns.push_back(conn);
    end
    kit.quiet();

    // The burst: connection setup first, then termination requests and unknown types
    foreach (raw_conns[i]) begin
      int unsigned conn = raw_conns[i];
      for (int unsigned n = 0; n < per_conn; n++) begin
        byte unsigned bytes[$];
        byte unsigned pdu_type;
        if (n == 0) pdu_type = (env.modes[conn].role == ROLE_TARGET) ? PDU_IC_REQ : PDU_IC_RESP;
        else if (env.rng.chance(50))
          pdu_type = (env.modes[conn].role == ROLE_TARGET) ? PDU_H2C_TERM_REQ : PDU_C2H_TERM_REQ;
        else pdu_type = 8'(env.rng.range(16, 255));
        env.raw_pdu(conn, pdu_type, bytes);
        env.stream(conn, bytes);
      end
    end
    fork
      slow_reader();
    join_none

    // Reads and capsules on the other connections
    env.wait_cycles(200);
    repeat (3)
      foreach (data_conns[i]) begin
        int unsigned conn = data_conns[i];
        if (env.modes[conn].role == ROLE_INITIATOR)
          void'(env.read_command(conn, 8192, 1448, 2, 1, env.rng.chance(50), 1'b0));
        else begin
          byte unsigned bytes[$];
          env.capsule_cmd(conn, 16'(env.rng.next32()), 600, 1'b0, bytes);
          env.stream(conn, bytes);
        end
      end
    foreach (data_conns[i]) kit.wait_records(data_conns[i], 200_000, "traffic beside the burst");
    data_done = env.cycle;
    waiting_at_done = raws_waiting();
    $display("ctl: cycle %0d other connections done, %0d of %0d raw records read, %0d waiting",
             data_done, raws_read, total, waiting_at_done);
    check(waiting_at_done != 0, $sformatf(
          "the other connections finished only after firmware had read every raw record (%0d)",
          raws_read
          ));

    // Every raw record, read slowly, and no fault
    while (raws_read < 64'(total) && env.cycle < data_done + 64'(total + 20) * read_period)
      env.wait_cycles(100);
    reading = 1'b0;
    check(raws_read == 64'(total), $sformatf("%0d of %0d raw records read", raws_read, total));
    check(env.model.faults.size() == 0, $sformatf("%0d connections faulted", env.model.faults.size()
          ));
    kit.expect_reg(REG_FAULT_STATUS, 0, "fault FIFO after the burst");
    kit.read(REG_ERR_STATUS, value);
    check(value == 0, $sformatf("%0d error log entries after the burst", value));
    kit.resume();
    env.wait_settled(100_000);
  endtask
endclass

// MODES AT RUN TIME
// Digests turned on after connection setup; receive alignment, in-capsule data size and
// maximum H2C data size changed between PDUs and within one; transmit alignment, MSS and the
// maximum H2C data size changed between requests; a role change refused; and mode writes
// hammered while traffic runs, each read back. A receive field takes effect at the next PDU
// header, a transmit field at the next PDU built.
class ero_test_mode_runtime extends ero_test_fw_bringup;
  int unsigned target = 0;
  int unsigned host = 1;
  ero_conn_mode written[int unsigned];  // last committed entry of each connection
  bit hammering;
  int unsigned hammered;

  function new(ero_env env);
    super.new(env);
  endfunction

  task capsule(int unsigned data_bytes);
    byte unsigned bytes[$];
    env.capsule_cmd(target, 16'(env.rng.next32()), data_bytes, 1'b0, bytes);
    env.stream(target, bytes);
  endtask

  // A receive field changed between PDUs of the target connection
  task receive_change(ero_conn_mode mode, string what);
    kit.wait_records(target, 50_000, what);
    commit_modes(target, mode);
  endtask

  // The same within a PDU: its header has arrived under the old mode, so the PDU keeps it
  task receive_change_within(ero_conn_mode mode, int unsigned data_bytes, string what);
    byte unsigned bytes[$];
    byte unsigned head[$];
    byte unsigned rest[$];
    longint unsigned offset;
    int unsigned waited = 0;
    kit.wait_records(target, 50_000, what);
    env.capsule_cmd(target, 16'(env.rng.next32()), data_bytes, 1'b0, bytes);
    foreach (bytes[i])
      if (i < bytes.size() / 2) head.push_back(bytes[i]);
      else rest.push_back(bytes[i]);
    offset = env.queued(target) + 64'(head.size());
    env.stream(target, head);
    while (env.arrived_bytes(
        target
    ) < offset && waited < 50_000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.arrived_bytes(target) >= offset, $sformatf("%s: first half never arrived", what));
    kit.commit(target, mode, 1'b0, 0, what);
    env.modes[target] = mode.copy();
    env.stream(target, rest);
    kit.wait_records(target, 50_000, what);
    env.model.modes[target] = mode.copy();
  endtask

  // A transmit field changed with nothing of the connection in flight
  task transmit_change(int unsigned conn, ero_conn_mode mode);
    tx_kit.tx.wait_sent(100_000);
    commit_modes(conn, mode);
  endtask

  // Commits of fields that traffic tolerates either way, each loaded back at once
  task hammer(int unsigned conn);
    bit live = env.modes.exists(conn) && env.modes[conn].enable;
    ero_conn_mode mode = live ? env.modes[conn].copy() : kit.disabled_mode(ROLE_TARGET, 256, 0);
    ero_mode_words words = new();
    ero_mode_words loaded = new();
    bit [31:0] status;
    bit refused;
    int unsigned reason;
    mode.weight   = env.rng.range(1, 15);
    mode.tx_pda   = 5'(ALIGN_CODES[env.rng.range(0, 5)]);
    mode.icd_size = 8192 + 4 * env.rng.range(0, 2048);
    if (conn == target) mode.maxh2c = 8192 + 4 * env.rng.range(0, 2048);
    if (live) tx_kit.tx.model.mode_pending(conn, mode);
    words.from_mode(mode);
    if (env.trace)
      $display(
          "ctl: cycle %0d commit of connection %0d, MODE_CTRL %h MAXH2C %0d ICD %0d",
          env.cycle,
          conn,
          words.ctrl,
          words.maxh2c,
          words.icd
      );
    env.firmware.commit(conn, words, refused, reason);
    check(!refused, $sformatf("hammered commit of connection %0d refused, reason %0d", conn, reason
          ));
    env.firmware.load(conn, loaded, status);
    check(words.diff(loaded) == "", $sformatf(
          "hammered commit of connection %0d lost:%s", conn, words.diff(loaded)));
    if (live) begin
      env.modes[conn] = mode.copy();
      env.model.modes[conn] = mode.copy();
      tx_kit.tx.model.mode_done(conn);
    end
    written[conn] = mode.copy();
    hammered++;
  endtask

  task body();
    int unsigned share = env.fair_share(reduced() ? env.conns : 16);
    int unsigned idle = (env.conns > 2) ? 2 : 0;
    ero_conn_mode mode;
    byte unsigned bytes[$];
    int tag;
    ero_tx_item item;

    tx_kit.attach();
    env.cap_backpressured = 1'b1;
    env.backpressure(1);

    // Setup with digests off, then digests on
    kit.phase("connection setup");
    enable(target, plain_mode(ROLE_TARGET, share));
    enable(host, plain_mode(ROLE_INITIATOR, share));
    wait_sent(ic_raw(host, PDU_IC_REQ, env.modes[host]));
    env.raw_pdu(target, PDU_IC_REQ, bytes);
    env.stream(target, bytes);
    wait_sent(ic_raw(target, PDU_IC_RESP, env.modes[target]));
    bytes.delete();
    env.raw_pdu(host, PDU_IC_RESP, bytes);
    env.stream(host, bytes);
    env.wait_settled(50_000);
    kit.phase("digests on");
    mode = env.modes[target].copy();
    mode.hdgst = 1'b1;
    mode.ddgst = 1'b1;
    receive_change(mode, "digests on, target");
    mode = env.modes[host].copy();
    mode.hdgst = 1'b1;
    mode.ddgst = 1'b1;
    transmit_change(host, mode);
    traffic(target, host);

    // Receive alignment and sizes between PDUs and within one
    kit.phase("receive fields");
    capsule(300);
    mode = env.modes[target].copy();
    mode.rx_pda = 5'd7;
    receive_change(mode, "receive alignment 32 bytes");
    capsule(300);
    mode = env.modes[target].copy();
    mode.rx_pda = 5'd3;
    receive_change_within(mode, 700, "receive alignment 16 bytes within a capsule");
    capsule(300);
    mode = env.modes[target].copy();
    mode.icd_size = 1024;
    mode.maxh2c = 4096;
    receive_change(mode, "in-capsule data 1,024 bytes, H2C data 4,096 bytes");
    capsule(1024);
    tag = env.take_tag();
    item = tx_kit.r2t(target, 16'h1234, 0, 10000, tag);
    item.item.follow_conn = target;
    env.data_pdus(target, PDU_H2C_DATA, 16'h1234, 16'(tag), 0, 10000, 4096, 1'b0, 1'b0,
                  item.item.follow);
    kit.wait_records(target, 100_000, "H2CData of 4,096 bytes");
    mode = env.modes[target].copy();
    mode.maxh2c = 16384;
    mode.icd_size = 8192;
    receive_change(mode, "H2C data 16,384 bytes");
    tag = env.take_tag();
    item = tx_kit.r2t(target, 16'h4321, 0, 20000, tag);
    item.item.follow_conn = target;
    env.data_pdus(target, PDU_H2C_DATA, 16'h4321, 16'(tag), 0, 20000, 16384, 1'b0, 1'b0,
                  item.item.follow);
    capsule(5000);
    kit.wait_records(target, 100_000, "H2CData of 16,384 bytes");

    // Transmit alignment, MSS and H2C data size between requests
    kit.phase("transmit fields");
    mode = env.modes[host].copy();
    mode.maxh2c = 4096;
    mode.tx_pda = 5'd15;
    mode.mss = 512;
    transmit_change(host, mode);
    void'(tx_kit.data(WR_H2C_DATA, host, 10000, 16'h1, 16'h2, 0, 1'b1, 1'b0));
    void'(tx_kit.capsule_cmd(host, 3000));
    mode = env.modes[host].copy();
    mode.maxh2c = 8192;
    mode.tx_pda = 5'd1;
    mode.mss = 1448;
    transmit_change(host, mode);
    void'(tx_kit.data(WR_H2C_DATA, host, 10000, 16'h3, 16'h4, 0, 1'b1, 1'b0));
    void'(tx_kit.capsule_cmd(host, 3000));
    tx_kit.tx.wait_sent(100_000);

    // Role change refused while enabled
    kit.phase("role change");
    mode = env.modes[target].copy();
    mode.role = ROLE_INITIATOR;
    kit.commit(target, mode, 1'b1, REASON_ROLE, "role change of an enabled connection");

    // Mode writes hammered while traffic runs
    kit.phase("hammered mode writes");
    hammering = 1'b1;
    fork
      begin
        for (int unsigned round = 0; round < 3; round++) begin
          for (int unsigned n = 0; n < 4; n++) begin
            capsule(env.rng.range(0, 4000));
            void'(tx_kit.capsule_resp(target));
            void'(tx_kit.data(
                WR_C2H_DATA,
                target,
                env.rng.range(
                    1, 9000
                ),
                16'(env.rng.next32()),
                16'h0,
                0,
                1'b1,
                env.rng.chance(
                    50)
            ));
            void'(tx_kit.capsule_cmd(host, env.rng.range(0, 4000)));
            void'(tx_kit.data(
                WR_H2C_DATA,
                host,
                env.rng.range(
                    1, 20000
                ),
                16'(env.rng.next32()),
                16'(env.rng.next32()),
                0,
                1'b1,
                1'b0
            ));
          end
          traffic(target, host);
        end
        hammering = 1'b0;
      end
      while (hammering) begin
        int unsigned pick = env.rng.range(0, 2);
        hammer((pick == 2 && idle != 0) ? idle : (pick == 0) ? target : host);
        env.wait_cycles(env.rng.range(0, 200));
      end
    join
    tx_kit.tx.wait_sent(200_000);
    env.wait_settled(100_000);
    $display("ctl: %0d mode writes during traffic", hammered);
    check(hammered >= 20, $sformatf("only %0d mode writes during traffic", hammered));
    foreach (written[conn]) begin
      ero_mode_words words = new();
      ero_mode_words loaded = new();
      bit [31:0] status;
      words.from_mode(written[conn]);
      env.firmware.load(conn, loaded, status);
      check(words.diff(loaded) == "", $sformatf(
            "entry of connection %0d after the hammered writes:%s", conn, words.diff(loaded)));
    end

    // In-capsule data over a lowered size faults the connection
    kit.phase("lowered in-capsule data size");
    mode = env.modes[target].copy();
    mode.icd_size = 1024;
    receive_change(mode, "in-capsule data 1,024 bytes again");
    capsule(1028);
    env.wait_settled(50_000);
    check(env.model.faults.size() == 1 && env.model.faults[0].allows(ERR_HDR_ICD), $sformatf(
          "%0d faults after in-capsule data over the size", env.model.faults.size()));
    begin
      bit done;
      kit.wait_fault(20_000, "in-capsule data over the size", done);
      if (done) kit.pop_fault(target, ERR_HDR_ICD, "in-capsule data over the size");
    end
  endtask
endclass

function automatic ero_test create_ctl_test(string name, ero_env env);
  ero_test_regs_fields  regs_fields;
  ero_test_reset_ports  reset_ports;
  ero_test_fw_bringup   fw_bringup;
  ero_test_icreq_burst  icreq_burst;
  ero_test_mode_runtime mode_runtime;
  ero_test_reg_header   reg_header;
  case (name)
    "regs_fields": begin
      regs_fields = new(env);
      return regs_fields;
    end
    "reset_ports": begin
      reset_ports = new(env);
      return reset_ports;
    end
    "fw_bringup": begin
      fw_bringup = new(env);
      return fw_bringup;
    end
    "icreq_burst": begin
      icreq_burst = new(env);
      return icreq_burst;
    end
    "mode_runtime": begin
      mode_runtime = new(env);
      return mode_runtime;
    end
    "reg_header": begin
      reg_header = new(env);
      return reg_header;
    end
    default: return null;
  endcase
endfunction
