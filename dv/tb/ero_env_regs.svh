// Reset values of the global registers
localparam int unsigned WR_CAP_RESET = 4;
localparam int unsigned BURST_MIN_RESET = 512;
localparam int unsigned QUANTUM_RESET = 512;
localparam int unsigned POOL_CAP_RESET = 64;
localparam int unsigned HOLD_CAP_RESET = 8;

// Refusal reasons of a mode commit
localparam int unsigned REASON_ROLE = 1;
localparam int unsigned REASON_SHARE = 2;
localparam int unsigned REASON_GUAR_FREE = 3;
localparam int unsigned REASON_ALIGN = 4;
localparam int unsigned REASON_WEIGHT_MSS = 5;
localparam int unsigned REASON_DISABLE = 6;
localparam int unsigned REASON_FENCED = 8;
localparam int unsigned REASON_MAXH2C = 7;
localparam int unsigned REASON_GRANT_WAIT = 9;

// Staged mode fields, as the registers hold them
class ero_mode_words;
  bit [31:0] ctrl;
  bit [31:0] maxh2c;
  bit [31:0] icd;
  bit [31:0] mss;
  bit [31:0] guar;
  bit [31:0] cap;

  function void from_mode(ero_conn_mode mode);
    ctrl = '0;
    ctrl[0] = mode.enable;
    ctrl[1] = mode.role == ROLE_TARGET;
    ctrl[2] = mode.hdgst;
    ctrl[3] = mode.ddgst;
    ctrl[12:8] = mode.rx_pda;
    ctrl[20:16] = mode.tx_pda;
    ctrl[27:24] = 4'(mode.weight);
    maxh2c = {8'd0, 24'(mode.maxh2c)};
    icd = {16'd0, 16'(mode.icd_size)};
    mss = {16'd0, 16'(mode.mss)};
    guar = {12'd0, 20'(mode.guar)};
    cap = {12'd0, 20'(mode.cap)};
  endfunction

  function string diff(ero_mode_words other);
    string text = "";
    if (ctrl != other.ctrl) text = {text, $sformatf(" MODE_CTRL %h/%h", other.ctrl, ctrl)};
    if (maxh2c != other.maxh2c)
      text = {text, $sformatf(" MODE_MAXH2C %h/%h", other.maxh2c, maxh2c)};
    if (icd != other.icd) text = {text, $sformatf(" MODE_ICD %h/%h", other.icd, icd)};
    if (mss != other.mss) text = {text, $sformatf(" MODE_MSS %h/%h", other.mss, mss)};
    if (guar != other.guar) text = {text, $sformatf(" MODE_G %h/%h", other.guar, guar)};
    if (cap != other.cap) text = {text, $sformatf(" MODE_K %h/%h", other.cap, cap)};
    return text;
  endfunction
endclass

// FIRMWARE
// Mode commands as firmware issues them, on top of the register driver.
class ero_env_firmware extends ero_register_driver;
  int unsigned disable_limit = 20_000;  // cycles a disable may be refused for a waiting grant
  longint unsigned command_written;  // edge at which the last MODE_CMD write was taken
  longint unsigned command_response;  // first edge at which that write's response was valid
  longint unsigned disable_written;  // first MODE_CMD write of the last retried disable
  longint unsigned disable_response;  // response to its last MODE_CMD write
  int unsigned grant_waits;  // disables refused with REASON_GRANT_WAIT

  function new(ero_axil_manager bus);
    super.new(bus);
  endfunction

  local function void complain(string text);
    errors++;
    $error("firmware: %s", text);
  endfunction

  task stage(ero_mode_words words);
    write(REG_MODE_CTRL, words.ctrl);
    write(REG_MODE_MAXH2C, words.maxh2c);
    write(REG_MODE_ICD, words.icd);
    write(REG_MODE_MSS, words.mss);
    write(REG_MODE_G, words.guar);
    write(REG_MODE_K, words.cap);
  endtask

  task read_staged(ero_mode_words words);
    read(REG_MODE_CTRL, words.ctrl);
    read(REG_MODE_MAXH2C, words.maxh2c);
    read(REG_MODE_ICD, words.icd);
    read(REG_MODE_MSS, words.mss);
    read(REG_MODE_G, words.guar);
    read(REG_MODE_K, words.cap);
  endtask

  // Command and wait for BUSY to clear; returns the final MODE_CMD value
  task command(int unsigned conn, bit [31:0] code, output bit [31:0] status);
    int unsigned polls = 0;
    write(REG_MODE_CONN, 32'(conn));
    write(REG_MODE_CMD, code);
    command_written  = bus.write_cycle[REG_MODE_CMD];
    command_response = bus.response_first;
    do begin
      read(REG_MODE_CMD, status);
      polls++;
    end while (status[0] && polls < 1000);
    if (status[0])
      complain($sformatf("MODE_CMD still busy after %0d polls, connection %0d", polls, conn));
  endtask

  task commit(int unsigned conn, ero_mode_words words, output bit refused,
              output int unsigned reason);
    bit [31:0] status;
    write(REG_MODE_CONN, 32'(conn));
    stage(words);
    command(conn, MODE_CMD_COMMIT, status);
    refused = status[1];
    reason  = 32'(status[7:4]);
  endtask

  // A disable is refused while a grant of the connection waits on rxcr, so it is committed again
  // until the grant has left. A grant waits only while the TCP engine holds rxcr ready low, and
  // a wait past disable_limit cycles is an error.
  task commit_disable(int unsigned conn, ero_mode_words words, output bit refused,
                      output int unsigned reason);
    disable_written = 0;
    forever begin
      commit(conn, words, refused, reason);
      if (disable_written == 0) disable_written = command_written;
      disable_response = command_response;
      if (!refused || reason != REASON_GRANT_WAIT) return;
      grant_waits++;
      if (bus.cycle - disable_written >= 64'(disable_limit)) begin
        complain($sformatf(
                 "disable of connection %0d still refused for a waiting grant %0d cycles after %s",
                 conn,
                 bus.cycle - disable_written,
                 $sformatf(
                     "its first commit at cycle %0d", disable_written
                 )
                 ));
        return;
      end
    end
  endtask

  task load(int unsigned conn, ero_mode_words words, output bit [31:0] status);
    command(conn, MODE_CMD_LOAD, status);
    read_staged(words);
  endtask
endclass

// REGISTER MAP
// Each register as the specification's table gives it. Fields of the global
// registers have no stated width, so they take the width of their glb_cfg_t field.
typedef enum {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_WO,
  ACCESS_CMD,   // MODE_CMD: writes are commands, reads the command status
  ACCESS_CLEAR  // ERR_OVERFLOW: a write clears it
} ero_reg_access_e;

class ero_reg_spec;
  string name;
  bit [15:0] address;
  ero_reg_access_e access;
  bit [31:0] fields;  // bits that may read as one
  bit [31:0] writable;  // bits that hold what is written
  bit [31:0] reset;
  bit [31:0] reset_known;  // bits whose value after reset is specified
endclass

class ero_reg_map;
  ero_reg_spec regs[$];

  local function void add(string name, bit [15:0] address, ero_reg_access_e access,
                          bit [31:0] fields, bit [31:0] reset, bit [31:0] reset_known);
    ero_reg_spec spec = new();
    spec.name = name;
    spec.address = address;
    spec.access = access;
    spec.fields = fields;
    spec.writable = (access == ACCESS_RW) ? fields : '0;
    spec.reset = reset;
    spec.reset_known = reset_known;
    regs.push_back(spec);
  endfunction

  function new(int unsigned conns, int unsigned contexts, int unsigned rxbuf_bytes);
    bit [31:0] conn_mask = 32'(conns - 1);
    bit [31:0] params = {16'(contexts / 16), 16'(conns)};
    bit [31:0] pool = 32'(rxbuf_bytes - 128 * conns);

    add("ID", REG_ID, ACCESS_RO, '1, ID_VALUE, '1);
    add("PARAMS", REG_PARAMS, ACCESS_RO, '1, params, '1);
    add("STATUS", REG_STATUS, ACCESS_RO, 32'h1, 32'h1, '1);
    add("WR_CAP", REG_WR_CAP, ACCESS_RW, 32'h3F, WR_CAP_RESET, '1);
    add("BURST_MIN", REG_BURST_MIN, ACCESS_RW, 32'h1FFF, BURST_MIN_RESET, '1);
    add("QUANTUM", REG_QUANTUM, ACCESS_RW, 32'hFFFF, QUANTUM_RESET, '1);
    add("POOL_CAP", REG_POOL_CAP, ACCESS_RW, 32'h3FF, POOL_CAP_RESET, '1);
    add("HOLD_CAP", REG_HOLD_CAP, ACCESS_RW, 32'h7F, HOLD_CAP_RESET, '1);
    add("MODE_CONN", REG_MODE_CONN, ACCESS_RW, conn_mask, 0, ~conn_mask);
    add("MODE_CTRL", REG_MODE_CTRL, ACCESS_RW, 32'h0F1F_1F0F, 0, 32'hF0E0_E0F0);
    add("MODE_MAXH2C", REG_MODE_MAXH2C, ACCESS_RW, 32'h00FF_FFFF, 0, 32'hFF00_0000);
    add("MODE_ICD", REG_MODE_ICD, ACCESS_RW, 32'h0000_FFFF, 0, 32'hFFFF_0000);
    add("MODE_MSS", REG_MODE_MSS, ACCESS_RW, 32'h0000_FFFF, 0, 32'hFFFF_0000);
    add("MODE_G", REG_MODE_G, ACCESS_RW, 32'h000F_FFFF, 0, 32'hFFF0_0000);
    add("MODE_K", REG_MODE_K, ACCESS_RW, 32'h000F_FFFF, 0, 32'hFFF0_0000);
    add("MODE_CMD", REG_MODE_CMD, ACCESS_CMD, 32'h0000_00F3, 0, '1);
    add("GUAR_FREE", REG_GUAR_FREE, ACCESS_RO, 32'h000F_FFFF, pool, '1);
    add("FENCE", REG_FENCE, ACCESS_WO, '0, 0, '1);
    add("CONN_STATUS", REG_CONN_STATUS, ACCESS_RO, 32'h1F, 0, '1);
    add("DIGEST_ERRS", REG_DIGEST_ERRS, ACCESS_RO, '1, 0, '1);
    add("FAULT_STATUS", REG_FAULT_STATUS, ACCESS_RO, 32'h7FF, 0, '1);
    add("FAULT_HEAD", REG_FAULT_HEAD, ACCESS_RO, 32'h801F_03FF, 0, 32'h8000_0000);
    add("FAULT_POP", REG_FAULT_POP, ACCESS_WO, '0, 0, '1);
    add("ERR_STATUS", REG_ERR_STATUS, ACCESS_RO, 32'hFF, 0, '1);
    add("ERR_HEAD", REG_ERR_HEAD, ACCESS_RO, 32'h811F_03FF, 0, 32'h8000_0000);
    add("ERR_TAG", REG_ERR_TAG, ACCESS_RO, 32'hFFFF, 0, 0);
    add("ERR_POP", REG_ERR_POP, ACCESS_WO, '0, 0, '1);
    add("ERR_OVERFLOW", REG_ERR_OVERFLOW, ACCESS_CLEAR, 32'hFFFF, 0, '1);
    add("IRQ_STATUS", REG_IRQ_STATUS, ACCESS_RO, 32'h7, 0, '1);
    add("IRQ_ENABLE", REG_IRQ_ENABLE, ACCESS_RW, 32'h7, 0, '1);
    add("EXQ_STATUS", REG_EXQ_STATUS, ACCESS_RO, 32'hFDFF_03FF, 0, 32'hFC00_0000);
    add("EXQ_POP", REG_EXQ_POP, ACCESS_WO, '0, 0, '1);
    for (int unsigned i = 0; i < 64; i++)
      add($sformatf("EXQ_DATA%0d", i), REG_EXQ_DATA + 16'(4 * i), ACCESS_RO, '1, 0, '1);
  endfunction

  function ero_reg_spec find(bit [15:0] address);
    foreach (regs[i]) if (regs[i].address == address) return regs[i];
    return null;
  endfunction
endclass
