// REGISTERS
localparam bit [15:0] REG_ID = 16'h000;
localparam bit [15:0] REG_PARAMS = 16'h004;
localparam bit [15:0] REG_STATUS = 16'h008;
localparam bit [15:0] REG_WR_CAP = 16'h010;
localparam bit [15:0] REG_BURST_MIN = 16'h014;
localparam bit [15:0] REG_QUANTUM = 16'h018;
localparam bit [15:0] REG_POOL_CAP = 16'h01C;
localparam bit [15:0] REG_HOLD_CAP = 16'h020;
localparam bit [15:0] REG_MODE_CONN = 16'h100;
localparam bit [15:0] REG_MODE_CTRL = 16'h104;
localparam bit [15:0] REG_MODE_MAXH2C = 16'h108;
localparam bit [15:0] REG_MODE_ICD = 16'h10C;
localparam bit [15:0] REG_MODE_MSS = 16'h110;
localparam bit [15:0] REG_MODE_G = 16'h114;
localparam bit [15:0] REG_MODE_K = 16'h118;
localparam bit [15:0] REG_MODE_CMD = 16'h11C;
localparam bit [15:0] REG_GUAR_FREE = 16'h120;
localparam bit [15:0] REG_FENCE = 16'h124;
localparam bit [15:0] REG_CONN_STATUS = 16'h128;
localparam bit [15:0] REG_DIGEST_ERRS = 16'h12C;
localparam bit [15:0] REG_FAULT_STATUS = 16'h140;
localparam bit [15:0] REG_FAULT_HEAD = 16'h144;
localparam bit [15:0] REG_FAULT_POP = 16'h148;
localparam bit [15:0] REG_ERR_STATUS = 16'h180;
localparam bit [15:0] REG_ERR_HEAD = 16'h184;
localparam bit [15:0] REG_ERR_TAG = 16'h188;
localparam bit [15:0] REG_ERR_POP = 16'h18C;
localparam bit [15:0] REG_ERR_OVERFLOW = 16'h190;
localparam bit [15:0] REG_IRQ_STATUS = 16'h1C0;
localparam bit [15:0] REG_IRQ_ENABLE = 16'h1C4;
localparam bit [15:0] REG_EXQ_STATUS = 16'h200;
localparam bit [15:0] REG_EXQ_POP = 16'h204;
localparam bit [15:0] REG_EXQ_DATA = 16'h400;

localparam bit [31:0] ID_VALUE = 32'h4552_4F31;
localparam bit [31:0] MODE_CMD_COMMIT = 32'd1;
localparam bit [31:0] MODE_CMD_LOAD = 32'd2;

// CONN_STATUS and IRQ_STATUS bits
localparam int unsigned CONN_ENABLED = 0;
localparam int unsigned CONN_FENCING = 1;
localparam int unsigned CONN_FENCED = 2;
localparam int unsigned CONN_CLOSED = 3;
localparam int unsigned CONN_REPORTED = 4;
localparam int unsigned IRQ_EXQ = 0;
localparam int unsigned IRQ_FAULT = 1;
localparam int unsigned IRQ_ERR = 2;

class ero_register_driver;
  ero_axil_manager bus;
  int unsigned errors;

  function new(ero_axil_manager bus);
    this.bus = bus;
  endfunction

  local function void fail(string text);
    errors++;
    $error("registers: %s", text);
  endfunction

  task write(bit [15:0] address, bit [31:0] data);
    bit [1:0] resp;
    bus.write(address, data, resp);
    if (resp != 2'b00) fail($sformatf("write of %h to %h answered %0d", data, address, resp));
  endtask

  task read(bit [15:0] address, output bit [31:0] data);
    bit [1:0] resp;
    bus.read(address, data, resp);
    if (resp != 2'b00) fail($sformatf("read of %h answered %0d", address, resp));
  endtask

  // Polls STATUS.INIT_DONE
  task wait_init(int unsigned reads_max, output bit done);
    bit [31:0] status;
    done = 1'b0;
    repeat (reads_max) begin
      read(REG_STATUS, status);
      if (status[0]) begin
        done = 1'b1;
        return;
      end
    end
  endtask

  function bit [31:0] mode_ctrl(ero_conn_mode mode);
    bit [31:0] value = '0;
    value[0] = mode.enable;
    value[1] = mode.role == ROLE_TARGET;
    value[2] = mode.hdgst;
    value[3] = mode.ddgst;
    value[12:8] = mode.rx_pda;
    value[20:16] = mode.tx_pda;
    value[27:24] = 4'(mode.weight);
    return value;
  endfunction

  // Oldest error log entry, removed; null when the log is empty
  task pop_error(output ero_error_entry entry, output bit fatal);
    bit [31:0] head;
    bit [31:0] tag;
    entry = null;
    fatal = 1'b0;
    read(REG_ERR_HEAD, head);
    if (!head[31]) return;
    read(REG_ERR_TAG, tag);
    write(REG_ERR_POP, 32'd1);
    entry = new();
    entry.conn = 32'(head[9:0]);
    entry.code = err_code_e'(head[20:16]);
    entry.tag = tag[15:0];
    fatal = head[24];
  endtask

  // Head record of the exception queue, removed; null when the queue is empty
  local function void padding_error(bit [31:0] status, int unsigned index, bit [31:0] word);
    errors++;
    $error("registers: EXQ_STATUS %h: EXQ_DATA byte %0d beyond the length, word %h", status, index,
           word);
  endfunction

  task pop_exception(output ero_cap_record record);
    bit [31:0] status;
    bit [31:0] word;
    int unsigned length;
    record = null;
    read(REG_EXQ_STATUS, status);
    if (!status[31]) return;
    record = new();
    record.conn = 32'(status[9:0]);
    length = 32'(status[24:16]);
    if (status[30:26] == 0 || status[30:26] > 16 || length < 4 || length > 256) begin
      errors++;
      $error("registers: EXQ_STATUS %h: %0d records, head record %0d bytes", status, status[30:26],
             length);
    end
    for (int unsigned i = 0; i < (length + 3) / 4; i++) begin
      read(REG_EXQ_DATA + 16'(4 * i), word);
      for (int unsigned b = 0; b < 4; b++)
      if (4 * i + b < length) record.bytes.push_back(word[8*b+:8]);
      else if (word[8*b+:8] != 0) padding_error(status, 4 * i + b, word);
    end

    // Bytes at and beyond the length read as zero
    if (length <= 252) begin
      read(REG_EXQ_DATA + 16'((length + 3) / 4 * 4), word);
      if (word != 0) padding_error(status, (length + 3) / 4 * 4, word);
    end
    write(REG_EXQ_POP, 32'd1);
  endtask

  // Stages every field, commits and waits for the command to finish
  task write_mode(int unsigned conn, ero_conn_mode mode, output bit refused,
                  output int unsigned reason);
    bit [31:0] status;
    write(REG_MODE_CONN, 32'(conn));
    write(REG_MODE_CTRL, mode_ctrl(mode));
    write(REG_MODE_MAXH2C, 32'(mode.maxh2c));
    write(REG_MODE_ICD, 32'(mode.icd_size));
    write(REG_MODE_MSS, 32'(mode.mss));
    write(REG_MODE_G, 32'(mode.guar));
    write(REG_MODE_K, 32'(mode.cap));
    write(REG_MODE_CMD, MODE_CMD_COMMIT);
    do read(REG_MODE_CMD, status); while (status[0]);
    refused = status[1];
    reason  = 32'(status[7:4]);
  endtask
endclass
