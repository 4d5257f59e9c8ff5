// Register block, mode table and configuration bus.
module ero_ctl
  import ero_pkg::*;
  import ero_ctl_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    parameter int RXBUF_BYTES = 262144,
    parameter int ERR_SOURCES = 3,
    parameter int DIGEST_SOURCE = 1,  // the only error port that reports digest errors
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
    input  logic     i_cfg_ready,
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
    input  logic                        i_close_valid,  // close flag applied by the buffer
    input  logic       [ CONN_ID_W-1:0] i_close_conn,

    // Receive credit grant on rxcr, as the TCP engine sees it
    input logic                 i_rxcr_valid,
    input logic                 i_rxcr_ready,
    input logic [CONN_ID_W-1:0] i_rxcr_conn,

    input  logic i_units_init_done,
    output logic o_init_done,
    output logic o_irq
);

  localparam int FAULT_COUNT_W = $clog2(CONNS + 1);
  localparam int IRQ_BITS = 3;

  logic init_seen_r;  // low in the first cycle after reset, so no access is taken then

  // AXI4-LITE HANDSHAKE
  // One write and one read at a time. A write's response waits until a mode command it starts has
  // finished, so firmware sees the command's result on the next read, and a FENCE write's response
  // waits until its mark is on the fence bus.
  logic write_take;
  logic read_take;
  logic bvalid_r;
  logic rvalid_r;
  logic [31:0] rdata_r;
  logic mode_hold;
  logic mode_busy;
  logic fence_hold_r;
  logic read_wait_r;  // a read whose data comes from a RAM
  logic [15:0] waddr;
  logic [31:0] wdata;
  logic [15:0] raddr;

  assign write_take = i_axil_awvalid && i_axil_wvalid && !bvalid_r && !mode_hold &&
      !fence_hold_r && init_seen_r && !(waddr == A_MODE_CMD && mode_busy);
  assign read_take = i_axil_arvalid && !rvalid_r && !read_wait_r && init_seen_r &&
      !(raddr == A_DIGEST_ERRS && !o_init_done);
  assign waddr = {i_axil_awaddr[15:2], 2'b00};
  assign raddr = {i_axil_araddr[15:2], 2'b00};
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
  logic [IRQ_BITS-1:0] irq_enable_r;

  // MODE TABLE
  mode_t stage;
  logic [CONN_W-1:0] mode_conn;
  logic mode_swept;
  logic mode_refused;
  refuse_e mode_reason;
  logic [CREDIT_W-1:0] guar_free;
  logic mode_done;
  logic cfg_enabling;
  logic status_enabled;
  logic status_fencing;
  logic status_fenced;
  logic status_closed;
  logic status_reported;
  logic cfg_ready;

  // The units take no configuration write before their init sweeps end, which can be after the
  // mode table's own sweep, so a commit also waits for them.
  assign cfg_ready = i_cfg_ready && i_units_init_done;

  ero_ctl_mode #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_mode (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_write          (write_take),
      .i_write_addr     (waddr),
      .i_write_data     (wdata),
      .i_status_fencing (status_fencing),
      .i_status_fenced  (status_fenced),
      .i_status_closed  (status_closed),
      .i_status_reported(status_reported),
      .i_rxcr_valid     (i_rxcr_valid),
      .i_rxcr_ready     (i_rxcr_ready),
      .i_rxcr_conn      (i_rxcr_conn),
      .o_stage          (stage),
      .o_conn           (mode_conn),
      .o_busy           (mode_busy),
      .o_swept          (mode_swept),
      .o_refused        (mode_refused),
      .o_reason         (mode_reason),
      .o_guar_free      (guar_free),
      .o_hold           (mode_hold),
      .o_done           (mode_done),
      .o_cfg_valid      (o_cfg_valid),
      .i_cfg_ready      (cfg_ready),
      .o_cfg_enabling   (cfg_enabling),
      .o_cfg            (o_cfg)
  );

  // GLOBAL REGISTER WRITES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glb_r.wr_cap <= 6'd4;
      glb_r.burst_min <= 13'd512;
      glb_r.quantum <= 16'd512;
      glb_r.pool_cap <= 10'd64;
      glb_r.hold_cap <= 7'd8;
      irq_enable_r <= '0;
    end else if (write_take) begin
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
        A_IRQ_ENABLE: irq_enable_r <= wdata[IRQ_BITS-1:0];
        default: ;
      endcase
    end
  end

  assign o_glb = glb_r;

  // FENCING
  logic fence_write;
  logic fence_request_r;
  logic [CONN_ID_W-1:0] fence_request_conn_r;
  logic fence_done;
  logic fault_pop_r;
  logic [FAULT_COUNT_W-1:0] fault_count;
  logic fault_valid;
  logic [CONN_ID_W-1:0] fault_conn;
  err_code_e fault_code;
  logic exq_marked;

  assign fence_write = write_take && waddr == A_FENCE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_request_r <= 1'b0;
      fence_request_conn_r <= '0;
      fault_pop_r <= 1'b0;
    end else begin
      fence_request_r <= fence_write;
      fence_request_conn_r <= wdata[CONN_ID_W-1:0];
      fault_pop_r <= write_take && waddr == A_FAULT_POP;
    end
  end

  ero_ctl_fence #(
      .CONNS  (CONNS),
      .SOURCES(ERR_SOURCES)
  ) u_fence (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_err_valid      (i_err_valid),
      .i_err            (i_err),
      .i_write_valid    (fence_request_r),
      .i_write_conn     (fence_request_conn_r),
      .o_write_done     (fence_done),
      .i_commit_valid   (o_cfg_valid),
      .i_commit_conn    (o_cfg.conn[CONN_W-1:0]),
      .i_commit_enable  (o_cfg.mode.enable),
      .i_close_valid    (i_close_valid),
      .i_close_conn     (i_close_conn),
      .i_status_conn    (mode_conn),
      .o_status_enabled (status_enabled),
      .o_status_fencing (status_fencing),
      .o_status_fenced  (status_fenced),
      .o_status_closed  (status_closed),
      .o_status_reported(status_reported),
      .i_fault_pop      (fault_pop_r),
      .o_fault_count    (fault_count),
      .o_fault_valid    (fault_valid),
      .o_fault_conn     (fault_conn),
      .o_fault_code     (fault_code),
      .i_marked_conn    (i_exq_conn),
      .o_marked         (exq_marked),
      .o_fence          (o_fence),
      .i_fence_ack      (i_fence_ack)
  );

  // DIGEST ERROR COUNTERS
  logic digest_event;
  logic count_read;
  logic count_request_r;
  logic [CONN_W-1:0] count_conn_r;
  logic count_ready;
  logic count_done;
  logic [31:0] count_data;

  assign digest_event = i_err_valid[DIGEST_SOURCE] &&
      (i_err[DIGEST_SOURCE].code == ERR_HDGST || i_err[DIGEST_SOURCE].code == ERR_DDGST) &&
      int'(i_err[DIGEST_SOURCE].conn) < CONNS;
  assign count_read = read_take && raddr == A_DIGEST_ERRS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_request_r <= 1'b0;
      count_conn_r <= '0;
    end else if (count_read) begin
      count_request_r <= 1'b1;
      count_conn_r <= mode_conn;
    end else if (count_ready) begin
      count_request_r <= 1'b0;
    end
  end

  ero_ctl_count #(
      .CONNS(CONNS)
  ) u_count (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_event_valid(digest_event),
      .i_event_conn (i_err[DIGEST_SOURCE].conn[CONN_W-1:0]),
      .i_event_data (i_err[DIGEST_SOURCE].code == ERR_DDGST),
      .i_clear_valid(cfg_enabling),
      .i_clear_conn (o_cfg.conn[CONN_W-1:0]),
      .i_read_valid (count_request_r),
      .o_read_ready (count_ready),
      .i_read_conn  (count_conn_r),
      .o_read_done  (count_done),
      .o_read_data  (count_data)
  );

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
      .i_drop_valid(o_fence.valid && o_fence.step == FS_MARK),
      .i_drop_conn (o_fence.conn),
      .i_discard   (exq_marked),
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
  logic [IRQ_BITS-1:0] irq_status;
  logic irq_r;

  assign irq_status = {log_valid, fault_valid, exq_head_valid};

  // READS
  // Exception queue words and digest error counters come from RAMs, so their data returns a cycle
  // or more after the take. The heads of the FIFOs show zero while empty, because their RAM output
  // is undefined then.
  logic exq_read_pending_r;
  logic [31:0] read_value;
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
      A_MODE_CONN: read_value = 32'(mode_conn);
      A_MODE_CTRL: begin
        read_value = {
          4'd0,
          stage.weight,
          3'd0,
          stage.tx_pda,
          3'd0,
          stage.rx_pda,
          4'd0,
          stage.ddgst,
          stage.hdgst,
          stage.role,
          stage.enable
        };
      end
      A_MODE_MAXH2C: read_value = 32'(stage.maxh2c);
      A_MODE_ICD: read_value = 32'(stage.icd_size);
      A_MODE_MSS: read_value = 32'(stage.mss);
      A_MODE_G: read_value = 32'(stage.guar);
      A_MODE_K: read_value = 32'(stage.cap);
      A_MODE_CMD: read_value = {24'd0, mode_reason, 2'd0, mode_refused, mode_busy};
      A_GUAR_FREE: read_value = 32'(guar_free);
      A_CONN_STATUS: begin
        read_value = {
          27'd0, status_reported, status_closed, status_fenced, status_fencing, status_enabled
        };
      end
      A_FAULT_STATUS: read_value = 32'(fault_count);
      A_FAULT_HEAD: begin
        if (fault_valid) begin
          read_value = {1'b1, 10'd0, fault_code, 6'd0, fault_conn};
        end
      end
      A_ERR_STATUS: read_value = 32'(log_count);
      A_ERR_HEAD: begin
        if (log_valid) begin
          read_value = {1'b1, 6'd0, log_head.fatal, 3'd0, log_head.code, 6'd0, log_head.conn};
        end
      end
      A_ERR_TAG: begin
        if (log_valid) begin
          read_value = 32'(log_head.tag);
        end
      end
      A_ERR_OVERFLOW: read_value = 32'(log_overflow);
      A_IRQ_STATUS: read_value = 32'(irq_status);
      A_IRQ_ENABLE: read_value = 32'(irq_enable_r);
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
      read_wait_r <= 1'b0;
      fence_hold_r <= 1'b0;
      irq_r <= 1'b0;
    end else begin
      init_seen_r <= 1'b1;
      irq_r <= |(irq_status & irq_enable_r);
      exq_read_pending_r <= exq_read;

      // Write response, held back while a mode command runs or a FENCE write waits for its mark
      if (fence_write) begin
        fence_hold_r <= 1'b1;
      end else if (fence_done) begin
        fence_hold_r <= 1'b0;
      end
      if (bvalid_r && i_axil_bready) begin
        bvalid_r <= 1'b0;
      end else if ((write_take && !fence_write &&
                    !(waddr == A_MODE_CMD && wdata[1:0] != 2'd0 && wdata[1:0] != 2'd3)) ||
                   mode_done || (fence_hold_r && fence_done)) begin
        bvalid_r <= 1'b1;
      end

      // Read data, from the RAMs a cycle or more after the take
      if (read_take && (exq_read || count_read)) begin
        read_wait_r <= 1'b1;
      end else if (exq_read_pending_r || count_done) begin
        read_wait_r <= 1'b0;
      end
      if (rvalid_r && i_axil_rready) begin
        rvalid_r <= 1'b0;
      end else if (read_take && !exq_read && !count_read) begin
        rvalid_r <= 1'b1;
        rdata_r  <= read_value;
      end else if (exq_read_pending_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= exq_read_data;
      end else if (count_done) begin
        rvalid_r <= 1'b1;
        rdata_r  <= count_data;
      end
    end
  end

  // Mode accesses wait for the sweep of the mode table. Plain registers answer at once.
  assign o_init_done = mode_swept && i_units_init_done;
  assign o_irq = irq_r;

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

  a_one_write_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mode_hold && fence_hold_r));

  a_fence_done_only_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_done |-> fence_hold_r);

  a_one_ram_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(exq_read_pending_r && (count_done || count_request_r)));

  a_count_done_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_done |-> read_wait_r);

  for (genvar source = 0; source < ERR_SOURCES; source++) begin : g_digest_source
    if (source != DIGEST_SOURCE) begin : g_other
      a_digest_errors_from_parse_only :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_err_valid[source] |-> i_err[source].code != ERR_HDGST &&
          i_err[source].code != ERR_DDGST);
    end
  end
`endif

endmodule
