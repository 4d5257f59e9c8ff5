// Register block, mode table and configuration bus.
module ero_ctl
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    parameter int RXBUF_BYTES = 262144,
    parameter int ERR_SOURCES = 3,
    localparam int CONN_W = $clog2(CONNS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [15:0] i_axil_awaddr,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [15:0] i_axil_araddr,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // Configuration to the units
    output logic     o_cfg_valid,
    output cfg_wr_t  o_cfg,
    output glb_cfg_t o_glb,

    // Errors from the units
    input logic [ERR_SOURCES-1:0] i_err_valid,
    input err_t                   i_err      [ERR_SOURCES],

    // Raw records from place
    input  logic                 i_exq_valid,
    output logic                 o_exq_ready,
    input  logic [CONN_ID_W-1:0] i_exq_conn,
    input  logic [   BEAT_W-1:0] i_exq_data,
    input  logic [ NBYTES_W-1:0] i_exq_nbytes,
    input  logic                 i_exq_first,
    input  logic                 i_exq_last,

    // Fencing
    output fence_cmd_t                  o_fence,
    input  logic       [FENCE_ACKS-1:0] i_fence_ack,
    input  logic                        i_close_valid,  // close flag taken on rx
    input  logic       [ CONN_ID_W-1:0] i_close_conn,

    input  logic i_units_init_done,
    output logic o_init_done,
    output logic o_irq
);

  // REGISTER MAP
  localparam logic [15:0] A_ID = 16'h000;
  localparam logic [15:0] A_PARAMS = 16'h004;
  localparam logic [15:0] A_STATUS = 16'h008;
  localparam logic [15:0] A_WR_CAP = 16'h010;
  localparam logic [15:0] A_BURST_MIN = 16'h014;
  localparam logic [15:0] A_QUANTUM = 16'h018;
  localparam logic [15:0] A_POOL_CAP = 16'h01C;
  localparam logic [15:0] A_HOLD_CAP = 16'h020;
  localparam logic [15:0] A_MODE_CONN = 16'h100;
  localparam logic [15:0] A_MODE_CTRL = 16'h104;
  localparam logic [15:0] A_MODE_MAXH2C = 16'h108;
  localparam logic [15:0] A_MODE_ICD = 16'h10C;
  localparam logic [15:0] A_MODE_MSS = 16'h110;
  localparam logic [15:0] A_MODE_G = 16'h114;
  localparam logic [15:0] A_MODE_K = 16'h118;
  localparam logic [15:0] A_MODE_CMD = 16'h11C;
  localparam logic [15:0] A_GUAR_FREE = 16'h120;
  localparam logic [15:0] A_ERR_STATUS = 16'h180;
  localparam logic [15:0] A_ERR_HEAD = 16'h184;
  localparam logic [15:0] A_ERR_TAG = 16'h188;
  localparam logic [15:0] A_ERR_POP = 16'h18C;
  localparam logic [15:0] A_ERR_OVERFLOW = 16'h190;
  localparam logic [15:0] A_IRQ_STATUS = 16'h1C0;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h1C4;
  localparam logic [15:0] A_EXQ_STATUS = 16'h200;
  localparam logic [15:0] A_EXQ_POP = 16'h204;
  localparam logic [15:0] A_EXQ_DATA = 16'h400;  // 64 words, up to 0x4FC

  localparam logic [31:0] ID_VALUE = 32'h4552_4F31;
  localparam int MODE_W = $bits(mode_t);
  localparam logic [CREDIT_W-1:0] GUAR_LIMIT = CREDIT_W'(RXBUF_BYTES - 2 * CELL_BYTES * CONNS);
  localparam logic [CREDIT_W-1:0] GUAR_MIN = CREDIT_W'(2 * CELL_BYTES);
  localparam logic [23:0] MAXH2C_MIN = 24'd4096;  // least MAXH2CDATA the transport binding allows

  typedef enum logic [3:0] {
    REFUSE_NONE    = 4'd0,
    REFUSE_LOCKED  = 4'd1,  // role, G or K changed while enabled
    REFUSE_SHARE   = 4'd2,  // G below two cells, or G or K not whole cells
    REFUSE_GUAR    = 4'd3,  // not enough of the buffer left for G
    REFUSE_ALIGN   = 4'd4,  // alignment code not supported
    REFUSE_SCHED   = 4'd5,  // weight zero or MSS too small
    REFUSE_DISABLE = 4'd6,  // disabling needs a completed fence
    REFUSE_MAXH2C  = 4'd7   // maximum H2C data size under 4 KiB or not whole dwords
  } refuse_e;

  typedef enum logic [2:0] {
    MODE_INIT,
    MODE_IDLE,
    MODE_READ,
    MODE_CHECK,
    MODE_APPLY
  } mode_state_e;

  logic init_seen_r;  // low in the first cycle after reset, so no access is taken then
  mode_state_e mode_state_r;

  // AXI4-LITE HANDSHAKE
  // One write and one read at a time. A write's response waits until a mode command it starts has
  // finished, so firmware sees the command's result on the next read.
  logic write_take;
  logic read_take;
  logic bvalid_r;
  logic rvalid_r;
  logic [31:0] rdata_r;
  logic write_hold_r;
  logic [15:0] waddr;
  logic [31:0] wdata;

  assign write_take = i_axil_awvalid && i_axil_wvalid && !bvalid_r && !write_hold_r && init_seen_r &&
      !({i_axil_awaddr[15:2], 2'b00} == A_MODE_CMD && mode_state_r != MODE_IDLE);
  assign read_take = i_axil_arvalid && !rvalid_r && init_seen_r;
  assign waddr = {i_axil_awaddr[15:2], 2'b00};
  assign wdata = {
    {8{i_axil_wstrb[3]}}, {8{i_axil_wstrb[2]}}, {8{i_axil_wstrb[1]}}, {8{i_axil_wstrb[0]}}
  } & i_axil_wdata;

  assign o_axil_awready = write_take;
  assign o_axil_wready = write_take;
  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp = 2'b00;
  assign o_axil_arready = read_take;
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = 2'b00;

  // Byte offsets within a word are ignored.
  logic unused_address_bits;
  assign unused_address_bits = ^{i_axil_awaddr[1:0], i_axil_araddr[1:0]};


  // GLOBAL REGISTERS
  glb_cfg_t glb_r;
  logic [31:0] irq_enable_r;

  // MODE STAGING AND TABLE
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
  cfg_wr_t cfg_r;
  logic mode_busy;
  logic [CONN_ID_W-1:0] mode_conn_id;

  always_comb begin
    mode_conn_id = '0;
    mode_conn_id[CONN_W-1:0] = mode_conn_r;
  end

  assign mode_busy = mode_state_r != MODE_IDLE;
  assign old_entry = mode_t'(mode_ram_rdata);

  ero_ram_sp #(
      .DEPTH(CONNS),
      .WIDTH(MODE_W)
  ) u_mode_ram (
      .i_clk  (i_clk),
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
  refuse_e check_reason_r;
  logic enabling_r;

  always_comb begin
    check_reason = REFUSE_NONE;
    if (old_entry.enable && (stage_r.role != old_entry.role || stage_r.guar != old_entry.guar ||
                             stage_r.cap != old_entry.cap)) begin
      check_reason = REFUSE_LOCKED;
    end else if (old_entry.enable && !stage_r.enable) begin
      check_reason = REFUSE_DISABLE;
    end else if (stage_r.guar < GUAR_MIN || stage_r.guar[5:0] != '0 || stage_r.cap[5:0] != '0) begin
      check_reason = REFUSE_SHARE;
    end else if (!old_entry.enable && stage_r.enable && guar_free_r < stage_r.guar) begin
      check_reason = REFUSE_GUAR;
    end else if (!pda_supported(stage_r.rx_pda) || !pda_supported(stage_r.tx_pda)) begin
      check_reason = REFUSE_ALIGN;
    end else if (stage_r.weight == '0 || stage_r.mss < 16'd128) begin
      check_reason = REFUSE_SCHED;
    end else if (stage_r.maxh2c < MAXH2C_MIN || stage_r.maxh2c[1:0] != '0) begin
      check_reason = REFUSE_MAXH2C;
    end
    if (mode_state_r == MODE_APPLY) begin
      check_reason = check_reason_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_state_r <= MODE_INIT;
      sweep_conn_r <= '0;
      mode_commit_r <= 1'b0;
      mode_refused_r <= 1'b0;
      mode_reason_r <= REFUSE_NONE;
      check_reason_r <= REFUSE_NONE;
      enabling_r <= 1'b0;
      guar_free_r <= GUAR_LIMIT;
      cfg_valid_r <= 1'b0;
      cfg_r <= '0;
      write_hold_r <= 1'b0;
    end else begin
      cfg_valid_r <= 1'b0;
      case (mode_state_r)
        MODE_INIT: begin
          sweep_conn_r <= sweep_conn_r + 1'b1;
          if (sweep_conn_r == CONN_W'(CONNS - 1)) begin
            mode_state_r <= MODE_IDLE;
          end
        end
        MODE_IDLE: begin
          if (write_take && waddr == A_MODE_CMD && (wdata[1:0] == 2'd1 || wdata[1:0] == 2'd2)) begin
            mode_commit_r <= wdata[1:0] == 2'd1;
            mode_state_r  <= MODE_READ;
            write_hold_r  <= 1'b1;
          end
        end
        MODE_READ: mode_state_r <= MODE_CHECK;
        MODE_CHECK: begin
          check_reason_r <= check_reason;
          enabling_r <= !old_entry.enable && stage_r.enable;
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
              cfg_r.conn  <= mode_conn_id;
              cfg_r.mode  <= stage_r;
              if (enabling_r) begin
                guar_free_r <= guar_free_r - stage_r.guar;
              end
            end
          end else begin
            mode_refused_r <= 1'b0;
            mode_reason_r  <= REFUSE_NONE;
          end
        end
        default:   mode_state_r <= MODE_IDLE;
      endcase
    end
  end

  // STAGED FIELDS AND GLOBAL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
      mode_conn_r <= '0;
      glb_r.wr_cap <= 6'd4;
      glb_r.burst_min <= 13'd512;
      glb_r.quantum <= 16'd512;
      glb_r.pool_cap <= 10'd64;
      glb_r.hold_cap <= 7'd8;
      irq_enable_r <= '0;
    end else begin
      if (mode_state_r == MODE_CHECK && !mode_commit_r) begin
        stage_r <= old_entry;
      end
      if (write_take) begin
        case (waddr)
          A_WR_CAP: begin
            if (wdata[5:0] != '0 && wdata[5:0] <= 6'd32) begin
              glb_r.wr_cap <= wdata[5:0];
            end
          end
          A_BURST_MIN: glb_r.burst_min <= wdata[12:0];
          A_QUANTUM: glb_r.quantum <= wdata[15:0];
          A_POOL_CAP: glb_r.pool_cap <= wdata[9:0];
          A_HOLD_CAP: glb_r.hold_cap <= wdata[6:0];
          A_MODE_CONN: mode_conn_r <= wdata[CONN_W-1:0];
          A_MODE_CTRL: begin
            stage_r.enable <= wdata[0];
            stage_r.role   <= role_e'(wdata[1]);
            stage_r.hdgst  <= wdata[2];
            stage_r.ddgst  <= wdata[3];
            stage_r.rx_pda <= wdata[12:8];
            stage_r.tx_pda <= wdata[20:16];
            stage_r.weight <= wdata[27:24];
          end
          A_MODE_MAXH2C: stage_r.maxh2c <= wdata[23:0];
          A_MODE_ICD: stage_r.icd_size <= wdata[15:0];
          A_MODE_MSS: stage_r.mss <= wdata[15:0];
          A_MODE_G: stage_r.guar <= wdata[CREDIT_W-1:0];
          A_MODE_K: stage_r.cap <= wdata[CREDIT_W-1:0];
          A_IRQ_ENABLE: irq_enable_r <= wdata;
          default: ;
        endcase
      end
    end
  end

  assign o_cfg_valid = cfg_valid_r;
  assign o_cfg = cfg_r;
  assign o_glb = glb_r;

  // ERROR LOG AND EXCEPTION QUEUE
  logic log_valid;
  err_t log_head;
  logic [7:0] log_count;
  logic [15:0] log_overflow;
  logic log_pop;
  logic log_clear_overflow;
  logic exq_head_valid;
  logic [CONN_ID_W-1:0] exq_head_conn;
  logic [8:0] exq_head_len;
  logic [4:0] exq_count;
  logic exq_pop;
  logic exq_read;
  logic [5:0] exq_read_word;
  logic [31:0] exq_read_data;

  assign log_pop = write_take && waddr == A_ERR_POP;
  assign log_clear_overflow = write_take && waddr == A_ERR_OVERFLOW;
  assign exq_pop = write_take && waddr == A_EXQ_POP;

  ero_ctl_log #(
      .SOURCES(ERR_SOURCES)
  ) u_log (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_err_valid     (i_err_valid),
      .i_err           (i_err),
      .o_head_valid    (log_valid),
      .o_head          (log_head),
      .o_count         (log_count),
      .o_overflow      (log_overflow),
      .i_pop           (log_pop),
      .i_clear_overflow(log_clear_overflow)
  );

  ero_ctl_exq u_exq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_exq_valid),
      .o_ready     (o_exq_ready),
      .i_conn      (i_exq_conn),
      .i_data      (i_exq_data),
      .i_nbytes    (i_exq_nbytes),
      .i_first     (i_exq_first),
      .i_last      (i_exq_last),
      .o_head_valid(exq_head_valid),
      .o_head_conn (exq_head_conn),
      .o_head_len  (exq_head_len),
      .o_count     (exq_count),
      .i_pop       (exq_pop),
      .i_read      (exq_read),
      .i_read_word (exq_read_word),
      .o_read_data (exq_read_data)
  );

  // INTERRUPT
  logic [31:0] irq_status;
  logic irq_r;

  assign irq_status = {29'd0, log_valid, 1'b0, exq_head_valid};

  // READS
  // Exception queue words come from a RAM, so their read data returns one cycle after the take.
  logic exq_read_pending_r;
  logic [31:0] read_value;
  logic [15:0] raddr;

  assign raddr = {i_axil_araddr[15:2], 2'b00};
  assign exq_read = read_take && raddr[15:8] == A_EXQ_DATA[15:8];
  assign exq_read_word = raddr[7:2];

  always_comb begin
    read_value = '0;
    case (raddr)
      A_ID: read_value = ID_VALUE;
      A_PARAMS: read_value = {16'(CONTEXTS / 16), 16'(CONNS)};
      A_STATUS: read_value = {31'd0, o_init_done};
      A_WR_CAP: read_value = 32'(glb_r.wr_cap);
      A_BURST_MIN: read_value = 32'(glb_r.burst_min);
      A_QUANTUM: read_value = 32'(glb_r.quantum);
      A_POOL_CAP: read_value = 32'(glb_r.pool_cap);
      A_HOLD_CAP: read_value = 32'(glb_r.hold_cap);
      A_MODE_CONN: read_value = 32'(mode_conn_r);
      A_MODE_CTRL: begin
        read_value = {
          4'd0,
          stage_r.weight,
          3'd0,
          stage_r.tx_pda,
          3'd0,
          stage_r.rx_pda,
          4'd0,
          stage_r.ddgst,
          stage_r.hdgst,
          stage_r.role,
          stage_r.enable
        };
      end
      A_MODE_MAXH2C: read_value = 32'(stage_r.maxh2c);
      A_MODE_ICD: read_value = 32'(stage_r.icd_size);
      A_MODE_MSS: read_value = 32'(stage_r.mss);
      A_MODE_G: read_value = 32'(stage_r.guar);
      A_MODE_K: read_value = 32'(stage_r.cap);
      A_MODE_CMD: read_value = {24'd0, mode_reason_r, 2'd0, mode_refused_r, mode_busy};
      A_GUAR_FREE: read_value = 32'(guar_free_r);
      A_ERR_STATUS: read_value = 32'(log_count);
      A_ERR_HEAD: begin
        read_value = {log_valid, 6'd0, log_head.fatal, 3'd0, log_head.code, 6'd0, log_head.conn};
      end
      A_ERR_TAG: read_value = 32'(log_head.tag);
      A_ERR_OVERFLOW: read_value = 32'(log_overflow);
      A_IRQ_STATUS: read_value = irq_status;
      A_IRQ_ENABLE: read_value = irq_enable_r;
      A_EXQ_STATUS: begin
        read_value = {exq_head_valid, exq_count, 1'b0, exq_head_len, 6'd0, exq_head_conn};
      end
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_seen_r <= 1'b0;
      bvalid_r <= 1'b0;
      rvalid_r <= 1'b0;
      rdata_r <= '0;
      exq_read_pending_r <= 1'b0;
      irq_r <= 1'b0;
    end else begin
      init_seen_r <= 1'b1;
      irq_r <= |(irq_status & irq_enable_r);
      exq_read_pending_r <= exq_read;

      // Write response, held back while a mode command runs
      if (bvalid_r && i_axil_bready) begin
        bvalid_r <= 1'b0;
      end else if ((write_take && !(waddr == A_MODE_CMD && wdata[1:0] != 2'd0 &&
                                      wdata[1:0] != 2'd3)) ||
                   (mode_state_r == MODE_APPLY)) begin
        bvalid_r <= 1'b1;
      end

      if (rvalid_r && i_axil_rready) begin
        rvalid_r <= 1'b0;
      end else if (read_take && !exq_read) begin
        rvalid_r <= 1'b1;
        rdata_r  <= read_value;
      end else if (exq_read_pending_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= exq_read_data;
      end
    end
  end

  // Mode accesses wait for the sweep of the mode table. Plain registers answer at once.
  assign o_init_done = mode_state_r != MODE_INIT && i_units_init_done;
  assign o_irq = irq_r;

  // FENCE
  logic unused_fence;
  assign unused_fence = ^{i_fence_ack, i_close_valid, i_close_conn};
  assign o_fence = '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_axil_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid);

  a_axil_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ));

  a_guar_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) guar_free_r <= GUAR_LIMIT);

  a_commit_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_take && waddr == A_MODE_CMD |-> mode_state_r == MODE_IDLE);

  a_cfg_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_valid |=> !o_cfg_valid);
`endif

endmodule
