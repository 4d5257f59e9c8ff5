// Mode table with its staged fields, commit checks and the guaranteed-share pool.
module ero_ctl_mode
  import ero_pkg::*;
  import ero_ctl_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int RXBUF_BYTES = 262144,
    localparam int CONN_W = $clog2(CONNS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register writes
    input logic        i_write,
    input logic [15:0] i_write_addr,
    input logic [31:0] i_write_data,

    // State of the selected connection, from the fence engine
    input logic i_status_fencing,
    input logic i_status_fenced,
    input logic i_status_closed,
    input logic i_status_reported,

    // Receive credit grant on rxcr
    input logic                 i_rxcr_valid,
    input logic                 i_rxcr_ready,
    input logic [CONN_ID_W-1:0] i_rxcr_conn,

    // Register fields
    output mode_t                  o_stage,
    output logic    [  CONN_W-1:0] o_conn,
    output logic                   o_busy,      // a command runs, or the sweep
    output logic                   o_swept,     // the init sweep has ended
    output logic                   o_refused,
    output refuse_e                o_reason,
    output logic    [CREDIT_W-1:0] o_guar_free,

    // Command write response
    output logic o_hold,  // a command write waits for its response
    output logic o_done,  // its response may go

    // Configuration to the units
    output logic    o_cfg_valid,
    input  logic    i_cfg_ready,     // the receive buffer's configuration queue has room
    output logic    o_cfg_enabling,  // the commit enabled a disabled connection
    output cfg_wr_t o_cfg
);

  localparam int MODE_W = $bits(mode_t);
  localparam logic [CREDIT_W-1:0] GUAR_LIMIT = CREDIT_W'(RXBUF_BYTES - 2 * CELL_BYTES * CONNS);
  localparam logic [CREDIT_W-1:0] GUAR_MIN = CREDIT_W'(2 * CELL_BYTES);
  localparam logic [23:0] MAXH2C_MIN = 24'd4096;  // least MAXH2CDATA the transport binding allows

  typedef enum logic [2:0] {
    MODE_INIT,
    MODE_IDLE,
    MODE_READ,
    MODE_CHECK,
    MODE_APPLY
  } mode_state_e;

  mode_state_e mode_state_r;
  mode_t stage_r;
  logic [CONN_W-1:0] mode_conn_r;
  logic mode_commit_r;  // the running command is a commit, else a load
  logic mode_refused_r;
  refuse_e mode_reason_r;
  refuse_e check_reason;
  mode_t old_entry;
  logic [CREDIT_W-1:0] guar_free_r;
  logic [CONN_W-1:0] sweep_conn_r;
  logic mode_ram_en;
  logic mode_ram_we;
  logic [CONN_W-1:0] mode_ram_addr;
  logic [MODE_W-1:0] mode_ram_wdata;
  logic [MODE_W-1:0] mode_ram_rdata;
  logic cfg_valid_r;
  logic cfg_enabling_r;
  cfg_wr_t cfg_r;
  logic write_hold_r;
  logic command_write;
  logic [CONN_ID_W-1:0] mode_conn_id;
  logic grant_wait_r;  // a grant was offered on rxcr and not taken in the last cycle
  logic [CONN_ID_W-1:0] grant_wait_conn_r;

  always_comb begin
    mode_conn_id = '0;
    mode_conn_id[CONN_W-1:0] = mode_conn_r;
  end

  assign command_write = i_write && i_write_addr == A_MODE_CMD &&
      (i_write_data[1:0] == MODE_CMD_COMMIT || i_write_data[1:0] == MODE_CMD_LOAD);
  assign old_entry = mode_t'(mode_ram_rdata);

  // TABLE
  ero_ram_sp #(
      .DEPTH(CONNS),
      .WIDTH(MODE_W)
  ) u_mode_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (mode_ram_en),
      .i_we   (mode_ram_we),
      .i_addr (mode_ram_addr),
      .i_wdata(mode_ram_wdata),
      .o_rdata(mode_ram_rdata)
  );

  always_comb begin
    mode_ram_en = 1'b0;
    mode_ram_we = 1'b0;
    mode_ram_addr = mode_conn_r;
    mode_ram_wdata = stage_r;
    case (mode_state_r)
      MODE_INIT: begin
        mode_ram_en = 1'b1;
        mode_ram_we = 1'b1;
        mode_ram_addr = sweep_conn_r;
        mode_ram_wdata = '0;
      end
      MODE_READ: mode_ram_en = 1'b1;
      MODE_APPLY: begin
        mode_ram_en = mode_commit_r && check_reason == REFUSE_NONE;
        mode_ram_we = mode_commit_r && check_reason == REFUSE_NONE;
      end
      default:   ;
    endcase
  end

  function automatic logic pda_supported(input logic [4:0] code);
    return code == 5'd0 || code == 5'd1 || code == 5'd3 || code == 5'd7 || code == 5'd15 ||
        code == 5'd31;
  endfunction

  // COMMIT CHECKS
  // Registered in MODE_CHECK so the comparisons and the subtraction sit in a cycle of their own.
  // Where several causes apply, the lowest reason is given.
  refuse_e check_reason_r;
  logic enabling_r;
  logic disabling_r;

  always_comb begin
    check_reason = REFUSE_NONE;
    if (old_entry.enable && (stage_r.role != old_entry.role || stage_r.guar != old_entry.guar ||
                             stage_r.cap != old_entry.cap)) begin
      check_reason = REFUSE_LOCKED;
    end else if (stage_r.guar < GUAR_MIN || stage_r.guar[5:0] != '0 || stage_r.cap[5:0] != '0) begin
      check_reason = REFUSE_SHARE;
    end else if (!old_entry.enable && stage_r.enable && guar_free_r < stage_r.guar) begin
      check_reason = REFUSE_GUAR;
    end else if (!pda_supported(stage_r.rx_pda) || !pda_supported(stage_r.tx_pda)) begin
      check_reason = REFUSE_ALIGN;
    end else if (stage_r.weight == '0 || stage_r.mss < 16'd128) begin
      check_reason = REFUSE_SCHED;
    end else if (old_entry.enable && !stage_r.enable &&
                 !(i_status_fenced && i_status_closed && !i_status_reported)) begin
      check_reason = REFUSE_DISABLE;
    end else if (stage_r.maxh2c < MAXH2C_MIN || stage_r.maxh2c[1:0] != '0) begin
      check_reason = REFUSE_MAXH2C;
    end else if (old_entry.enable && stage_r.enable && (i_status_fencing || i_status_fenced)) begin
      check_reason = REFUSE_FENCED;
    end else if (!stage_r.enable && grant_wait_r && grant_wait_conn_r == mode_conn_id) begin
      check_reason = REFUSE_GRANT_WAIT;
    end
    if (mode_state_r == MODE_APPLY) begin
      check_reason = check_reason_r;
    end
  end

  // COMMANDS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_state_r <= MODE_INIT;
      sweep_conn_r <= '0;
      mode_commit_r <= 1'b0;
      mode_refused_r <= 1'b0;
      mode_reason_r <= REFUSE_NONE;
      check_reason_r <= REFUSE_NONE;
      enabling_r <= 1'b0;
      disabling_r <= 1'b0;
      guar_free_r <= GUAR_LIMIT;
      cfg_valid_r <= 1'b0;
      cfg_enabling_r <= 1'b0;
      cfg_r <= '0;
      write_hold_r <= 1'b0;
    end else begin
      cfg_valid_r <= 1'b0;
      cfg_enabling_r <= 1'b0;
      case (mode_state_r)
        MODE_INIT: begin
          sweep_conn_r <= sweep_conn_r + 1'b1;
          if (sweep_conn_r == CONN_W'(CONNS - 1)) begin
            mode_state_r <= MODE_IDLE;
          end
        end
        MODE_IDLE: begin
          if (command_write) begin
            mode_commit_r <= i_write_data[1:0] == MODE_CMD_COMMIT;
            mode_state_r  <= MODE_READ;
            write_hold_r  <= 1'b1;
          end
        end
        // A commit waits here until the receive buffer can queue its write, so the checks
        // still see the state that the write meets. Writes are at least 4 cycles apart and only
        // they fill that queue, so the room seen here is still there three cycles later.
        MODE_READ: begin
          if (!mode_commit_r || i_cfg_ready) begin
            mode_state_r <= MODE_CHECK;
          end
        end
        MODE_CHECK: begin
          check_reason_r <= check_reason;
          enabling_r <= !old_entry.enable && stage_r.enable;
          disabling_r <= old_entry.enable && !stage_r.enable;
          mode_state_r <= MODE_APPLY;
        end
        MODE_APPLY: begin
          mode_state_r <= MODE_IDLE;
          write_hold_r <= 1'b0;
          if (mode_commit_r) begin
            mode_refused_r <= check_reason_r != REFUSE_NONE;
            mode_reason_r  <= check_reason_r;
            if (check_reason_r == REFUSE_NONE) begin
              cfg_valid_r <= 1'b1;
              cfg_enabling_r <= enabling_r;
              cfg_r.conn <= mode_conn_id;
              cfg_r.mode <= stage_r;
              // G cannot change while enabled, so the staged G is the one given out.
              if (enabling_r) begin
                guar_free_r <= guar_free_r - stage_r.guar;
              end else if (disabling_r) begin
                guar_free_r <= guar_free_r + stage_r.guar;
              end
            end
          end else begin
            mode_refused_r <= 1'b0;
            mode_reason_r  <= REFUSE_NONE;
          end
        end
        default: mode_state_r <= MODE_IDLE;
      endcase
    end
  end

  // GRANT ON RXCR
  // A grant offered and not taken is still offered in the next cycle, so the registered copy
  // shows a grant that waits in the check cycle. Once CLOSED is set the close has already dropped
  // the connection's queued grants and no new one is made, so a grant of it that is not seen here
  // can never be offered again before the next enable.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_wait_r <= 1'b0;
      grant_wait_conn_r <= '0;
    end else begin
      grant_wait_r <= i_rxcr_valid && !i_rxcr_ready;
      grant_wait_conn_r <= i_rxcr_conn;
    end
  end

  // STAGED FIELDS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
      mode_conn_r <= '0;
    end else begin
      if (mode_state_r == MODE_CHECK && !mode_commit_r) begin
        stage_r <= old_entry;
      end
      if (i_write) begin
        case (i_write_addr)
          A_MODE_CONN: mode_conn_r <= i_write_data[CONN_W-1:0];
          A_MODE_CTRL: begin
            stage_r.enable <= i_write_data[0];
            stage_r.role   <= role_e'(i_write_data[1]);
            stage_r.hdgst  <= i_write_data[2];
            stage_r.ddgst  <= i_write_data[3];
            stage_r.rx_pda <= i_write_data[12:8];
            stage_r.tx_pda <= i_write_data[20:16];
            stage_r.weight <= i_write_data[27:24];
          end
          A_MODE_MAXH2C: stage_r.maxh2c <= i_write_data[23:0];
          A_MODE_ICD: stage_r.icd_size <= i_write_data[15:0];
          A_MODE_MSS: stage_r.mss <= i_write_data[15:0];
          A_MODE_G: stage_r.guar <= i_write_data[CREDIT_W-1:0];
          A_MODE_K: stage_r.cap <= i_write_data[CREDIT_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // No mode field has bits above 27.
  logic unused_write_bits;
  assign unused_write_bits = ^i_write_data[31:28];

  // OUTPUTS
  assign o_stage = stage_r;
  assign o_conn = mode_conn_r;
  assign o_busy = mode_state_r != MODE_IDLE;
  assign o_swept = mode_state_r != MODE_INIT;
  assign o_refused = mode_refused_r;
  assign o_reason = mode_reason_r;
  assign o_guar_free = guar_free_r;
  assign o_hold = write_hold_r;
  assign o_done = mode_state_r == MODE_APPLY;
  assign o_cfg_valid = cfg_valid_r;
  assign o_cfg_enabling = cfg_enabling_r;
  assign o_cfg = cfg_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_guar_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) guar_free_r <= GUAR_LIMIT);

  a_command_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write && i_write_addr == A_MODE_CMD |-> mode_state_r == MODE_IDLE);

  a_no_write_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !write_hold_r);

  a_disable_meets_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_state_r == MODE_CHECK && mode_commit_r && !stage_r.enable &&
      check_reason == REFUSE_NONE |-> !(i_rxcr_valid && i_rxcr_conn == mode_conn_id));

  a_cfg_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_valid |-> i_cfg_ready);

  a_commit_waits_for_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_state_r == MODE_READ && mode_commit_r && !i_cfg_ready |=> mode_state_r == MODE_READ);

  a_cfg_four_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_valid |=> !o_cfg_valid [* 3]);

  a_guar_never_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_state_r == MODE_APPLY && mode_commit_r && check_reason_r == REFUSE_NONE |->
      (enabling_r ? guar_free_r >= stage_r.guar :
       disabling_r ? {1'b0, guar_free_r} + {1'b0, stage_r.guar} <= {1'b0, GUAR_LIMIT} : 1'b1));
`endif

endmodule
