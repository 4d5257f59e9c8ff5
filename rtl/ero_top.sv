// NVMe/TCP PDU offload engine, top level.
module ero_top
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    parameter int RXBUF_BYTES = 262144,
    parameter int TXLAND_BYTES = 65536
) (
    input logic i_clk,
    input logic i_rst_n,

    // Receive stream from the TCP engine
    input  logic                      i_rx_tvalid,
    output logic                      o_rx_tready,
    input  logic     [    BEAT_W-1:0] i_rx_tdata,
    input  logic     [BEAT_BYTES-1:0] i_rx_tkeep,
    input  logic                      i_rx_tlast,
    input  rx_user_t                  i_rx_tuser,

    // Receive-credit grants
    output logic    o_rxcr_valid,
    input  logic    i_rxcr_ready,
    output credit_t o_rxcr_data,

    // Transmit stream to the TCP engine
    output logic                      o_tx_tvalid,
    input  logic                      i_tx_tready,
    output logic     [    BEAT_W-1:0] o_tx_tdata,
    output logic     [BEAT_BYTES-1:0] o_tx_tkeep,
    output logic                      o_tx_tlast,
    output rx_user_t                  o_tx_tuser,

    // Send-window credit
    input  logic    i_txcr_valid,
    output logic    o_txcr_ready,
    input  credit_t i_txcr_data,

    // Capsules and notices to the NVMe queue logic
    output logic                       o_cap_tvalid,
    input  logic                       i_cap_tready,
    output logic      [    BEAT_W-1:0] o_cap_tdata,
    output logic      [BEAT_BYTES-1:0] o_cap_tkeep,
    output logic                       o_cap_tlast,
    output cap_user_t                  o_cap_tuser,

    // Work requests
    input  logic                  i_wr_tvalid,
    output logic                  o_wr_tready,
    input  logic [    BEAT_W-1:0] i_wr_tdata,
    input  logic [BEAT_BYTES-1:0] i_wr_tkeep,
    input  logic                  i_wr_tlast,

    // AXI4 manager
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [    ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [    BEAT_W-1:0] o_axi_wdata,
    output logic [BEAT_BYTES-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [    ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [    BEAT_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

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

    output logic o_irq
);

  localparam int SIDE_W = $bits(slice_side_t);
  localparam int ERR_SOURCES = 4;

  // CONFIGURATION
  logic cfg_valid;
  logic cfg_ready;  // the receive buffer can queue a configuration write
  cfg_wr_t cfg;
  glb_cfg_t glb;
  logic init_done;
  logic ingress_init_done;
  logic parse_init_done;
  logic rxbuf_init_done;
  logic place_init_done;
  logic intake_init_done;
  logic sched_init_done;
  logic build_init_done;
  logic [ERR_SOURCES-1:0] err_valid;
  err_t err[ERR_SOURCES];
  fence_cmd_t fence;
  logic [FENCE_ACKS-1:0] fence_ack;
  logic close_valid;  // a close flag applied by the receive buffer's credit
  logic [CONN_ID_W-1:0] close_conn;

  // RECEIVE: INGRESS
  logic slice_valid;
  slice_t slice;
  logic slice_credit;
  logic rx_tready;

  // Nothing is taken before every table is initialised. Every ready and valid of the ports is low
  // while i_rst_n is low, because the units drop what they hold or take at the next edge.
  assign o_rx_tready = rx_tready && init_done && i_rst_n;

  ero_rx_ingress #(
      .CONNS(CONNS)
  ) u_rx_ingress (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rx_tvalid   (i_rx_tvalid && init_done),
      .o_rx_tready   (rx_tready),
      .i_rx_tdata    (i_rx_tdata),
      .i_rx_tkeep    (i_rx_tkeep),
      .i_rx_tlast    (i_rx_tlast),
      .i_rx_tuser    (i_rx_tuser),
      .i_cfg_valid   (cfg_valid),
      .i_cfg         (cfg),
      .i_fence_valid (fence.valid && fence.step == FS_MARK),
      .i_fence_conn  (fence.conn),
      .o_slice_valid (slice_valid),
      .o_slice       (slice),
      .i_slice_credit(slice_credit),
      .o_err_valid   (err_valid[0]),
      .o_err         (err[0]),
      .o_init_done   (ingress_init_done)
  );

  // RECEIVE: CRC
  logic crc_valid;
  logic [CONN_ID_W-1:0] crc_conn;
  logic [BEAT_W-1:0] crc_data;
  crc_region_t crc_region[SLICE_REGIONS];
  crc_check_t crc_check[SLICE_CHECKS];
  logic [SIDE_W-1:0] crc_side;
  logic [SLICE_CHECKS-1:0] crc_check_ok;
  logic [31:0] crc_value_unused[SLICE_REGIONS];
  crc_region_t slice_region[SLICE_REGIONS];
  crc_check_t slice_check[SLICE_CHECKS];
  slice_t crc_slice;

  for (genvar region = 0; region < SLICE_REGIONS; region++) begin : g_region
    assign slice_region[region] = slice.region[region];
    assign crc_slice.region[region] = crc_region[region];
  end
  for (genvar check = 0; check < SLICE_CHECKS; check++) begin : g_check
    assign slice_check[check] = slice.check[check];
    assign crc_slice.check[check] = crc_check[check];
  end
  assign crc_slice.conn = crc_conn;
  assign crc_slice.data = crc_data;
  assign crc_slice.side = slice_side_t'(crc_side);

  ero_crc #(
      .CONNS (CONNS),
      .SIDE_W(SIDE_W)
  ) u_rx_crc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (slice_valid),
      .i_conn    (slice.conn),
      .i_data    (slice.data),
      .i_region  (slice_region),
      .i_check   (slice_check),
      .i_side    (slice.side),
      .o_valid   (crc_valid),
      .o_conn    (crc_conn),
      .o_data    (crc_data),
      .o_region  (crc_region),
      .o_check   (crc_check),
      .o_side    (crc_side),
      .o_check_ok(crc_check_ok),
      .o_crc     (crc_value_unused)
  );

  // RECEIVE: PARSE
  logic chunk_valid;
  logic chunk_ready;
  rxb_chunk_t chunk;

  ero_rx_parse #(
      .CONNS   (CONNS),
      .CONTEXTS(CONTEXTS)
  ) u_rx_parse (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slice_valid (crc_valid),
      .i_slice       (crc_slice),
      .i_check_ok    (crc_check_ok),
      .o_slice_credit(slice_credit),
      .i_cfg_valid   (cfg_valid),
      .i_cfg         (cfg),
      .o_chunk_valid (chunk_valid),
      .i_chunk_ready (chunk_ready),
      .o_chunk       (chunk),
      .o_err_valid   (err_valid[1]),
      .o_err         (err[1]),
      .o_init_done   (parse_init_done)
  );

  // RECEIVE: BUFFER
  logic [CONNS-1:0] rdy_data;
  logic [CONNS-1:0] rdy_ctl;
  logic stat_req_valid;
  logic [CONN_ID_W-1:0] stat_req_conn;
  logic stat_valid;
  rxb_stat_t stat;
  logic rd_req_valid;
  logic rd_req_ready;
  rxb_rd_req_t rd_req;
  logic rd_beat_valid;
  logic rd_beat_ready;
  rxb_rd_beat_t rd_beat;
  logic need_valid;
  rxb_need_t need;
  logic rxcr_valid;

  assign o_rxcr_valid = rxcr_valid && i_rst_n;

  ero_rx_buf #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_rx_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_chunk_valid(chunk_valid),
      .o_chunk_ready(chunk_ready),
      .i_chunk      (chunk),
      .i_cfg_valid  (cfg_valid),
      .o_cfg_ready  (cfg_ready),
      .i_cfg        (cfg),
      .o_rxcr_valid (rxcr_valid),
      .i_rxcr_ready (i_rxcr_ready),
      .o_rxcr       (o_rxcr_data),
      .o_rdy_data   (rdy_data),
      .o_rdy_ctl    (rdy_ctl),
      .i_stat_valid (stat_req_valid),
      .i_stat_conn  (stat_req_conn),
      .o_stat_valid (stat_valid),
      .o_stat       (stat),
      .i_rd_valid   (rd_req_valid),
      .o_rd_ready   (rd_req_ready),
      .i_rd         (rd_req),
      .o_rd_valid   (rd_beat_valid),
      .i_rd_ready   (rd_beat_ready),
      .o_rd         (rd_beat),
      .i_need_valid (need_valid),
      .i_need       (need),
      .i_fence      (fence),
      .o_fence_ack  (fence_ack[FACK_RXBUF]),
      .o_close_valid(close_valid),
      .o_close_conn (close_conn),
      .o_init_done  (rxbuf_init_done)
  );

  // RECEIVE: PLACE
  logic ctx_valid;
  logic ctx_ready;
  ctx_setup_t ctx;
  logic ctx_done;
  logic place_cap_tvalid;
  logic place_cap_tready;
  logic [BEAT_W-1:0] place_cap_tdata;
  logic [BEAT_BYTES-1:0] place_cap_tkeep;
  logic place_cap_tlast;
  cap_user_t place_cap_tuser;
  logic exq_valid;
  logic exq_ready;
  logic [CONN_ID_W-1:0] exq_conn;
  logic [BEAT_W-1:0] exq_data;
  logic [NBYTES_W-1:0] exq_nbytes;
  logic exq_first;
  logic exq_last;
  logic place_arvalid;
  logic place_arready;
  logic [AXI_ID_W-1:0] place_arid;
  logic [ADDR_W-1:0] place_araddr;
  logic [7:0] place_arlen;
  logic [2:0] place_arsize_unused;
  logic [1:0] place_arburst_unused;
  logic place_rvalid;
  logic place_rready;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;

  assign o_axi_awvalid = axi_awvalid && i_rst_n;
  assign o_axi_wvalid  = axi_wvalid && i_rst_n;
  assign o_axi_bready  = axi_bready && i_rst_n;

  ero_place #(
      .CONNS   (CONNS),
      .CONTEXTS(CONTEXTS)
  ) u_place (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rdy_data   (rdy_data),
      .i_rdy_ctl    (rdy_ctl),
      .o_stat_valid (stat_req_valid),
      .o_stat_conn  (stat_req_conn),
      .i_stat_valid (stat_valid),
      .i_stat       (stat),
      .o_rd_valid   (rd_req_valid),
      .i_rd_ready   (rd_req_ready),
      .o_rd         (rd_req),
      .i_rd_valid   (rd_beat_valid),
      .o_rd_ready   (rd_beat_ready),
      .i_rd         (rd_beat),
      .o_need_valid (need_valid),
      .o_need       (need),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_axi_arvalid(place_arvalid),
      .i_axi_arready(place_arready),
      .o_axi_arid   (place_arid),
      .o_axi_araddr (place_araddr),
      .o_axi_arlen  (place_arlen),
      .o_axi_arsize (place_arsize_unused),
      .o_axi_arburst(place_arburst_unused),
      .i_axi_rvalid (place_rvalid),
      .o_axi_rready (place_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_ctx_valid  (ctx_valid),
      .o_ctx_ready  (ctx_ready),
      .i_ctx        (ctx),
      .o_ctx_done   (ctx_done),
      .o_cap_tvalid (place_cap_tvalid),
      .i_cap_tready (place_cap_tready),
      .o_cap_tdata  (place_cap_tdata),
      .o_cap_tkeep  (place_cap_tkeep),
      .o_cap_tlast  (place_cap_tlast),
      .o_cap_tuser  (place_cap_tuser),
      .o_exq_valid  (exq_valid),
      .i_exq_ready  (exq_ready),
      .o_exq_conn   (exq_conn),
      .o_exq_data   (exq_data),
      .o_exq_nbytes (exq_nbytes),
      .o_exq_first  (exq_first),
      .o_exq_last   (exq_last),
      .i_cfg_valid  (cfg_valid),
      .i_cfg        (cfg),
      .i_glb        (glb),
      .o_err_valid  (err_valid[2]),
      .o_err        (err[2]),
      .i_fence      (fence),
      .o_fence_ack  (fence_ack[FACK_PLACE]),
      .o_init_done  (place_init_done)
  );

  // TRANSMIT: INTAKE
  logic intake_ntc_valid;
  logic intake_ntc_ready;
  notice_t intake_ntc;
  logic wr_tready;
  logic ready_valid;
  logic [CONN_ID_W-1:0] ready_conn;
  logic [TXB_ENTRY_W-1:0] ready_entry;
  logic ready_room;
  logic desc_re;
  logic [TXB_ENTRY_W-1:0] desc_entry;
  tx_desc_t desc;
  logic pool_hold;
  logic pool_re;
  logic [TXB_ENTRY_W-1:0] pool_entry;
  logic [1:0] pool_beat;
  logic [BEAT_W-1:0] pool_rdata;
  logic retire_valid;
  logic retire_ready;
  logic [CONN_ID_W-1:0] retire_conn;
  logic [TXB_ENTRY_W-1:0] retire_entry;

  assign o_wr_tready = wr_tready && init_done && i_rst_n;

  ero_tx_intake #(
      .CONNS(CONNS)
  ) u_tx_intake (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_tvalid   (i_wr_tvalid && init_done),
      .o_wr_tready   (wr_tready),
      .i_wr_tdata    (i_wr_tdata),
      .i_wr_tkeep    (i_wr_tkeep),
      .i_wr_tlast    (i_wr_tlast),
      .i_cfg_valid   (cfg_valid),
      .i_cfg         (cfg),
      .i_glb         (glb),
      .o_ctx_valid   (ctx_valid),
      .i_ctx_ready   (ctx_ready),
      .o_ctx         (ctx),
      .i_ctx_done    (ctx_done),
      .o_ntc_valid   (intake_ntc_valid),
      .i_ntc_ready   (intake_ntc_ready),
      .o_ntc         (intake_ntc),
      .o_ready_valid (ready_valid),
      .o_ready_conn  (ready_conn),
      .o_ready_entry (ready_entry),
      .i_ready_room  (ready_room),
      .i_desc_re     (desc_re),
      .i_desc_entry  (desc_entry),
      .o_desc        (desc),
      .i_pool_hold   (pool_hold),
      .i_pool_re     (pool_re),
      .i_pool_entry  (pool_entry),
      .i_pool_beat   (pool_beat),
      .o_pool_rdata  (pool_rdata),
      .i_retire_valid(retire_valid),
      .o_retire_ready(retire_ready),
      .i_retire_conn (retire_conn),
      .i_retire_entry(retire_entry),
      .i_fence       (fence),
      .o_fence_ack   (fence_ack[FACK_INTAKE]),
      .o_init_done   (intake_init_done)
  );

  // TRANSMIT: SCHEDULER
  logic job_valid;
  logic job_ready;
  logic [CONN_ID_W-1:0] job_conn;
  logic [15:0] job_bytes;
  logic work_valid;
  logic [CONN_ID_W-1:0] work_conn;
  logic idle_valid;
  logic [CONN_ID_W-1:0] idle_conn;
  logic block_valid;
  logic [CONN_ID_W-1:0] block_conn;
  logic block;
  logic done_valid;
  logic [CONN_ID_W-1:0] done_conn;
  logic [15:0] done_max;
  logic [15:0] done_used;
  logic txcr_ready;

  // No window credit is taken before every table is initialised.
  assign o_txcr_ready = txcr_ready && init_done && i_rst_n;

  ero_tx_sched #(
      .CONNS(CONNS)
  ) u_tx_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg_valid  (cfg_valid),
      .i_cfg        (cfg),
      .i_glb        (glb),
      .i_txcr_valid (i_txcr_valid && init_done),
      .o_txcr_ready (txcr_ready),
      .i_txcr       (i_txcr_data),
      .i_work_valid (work_valid),
      .i_work_conn  (work_conn),
      .i_idle_valid (idle_valid),
      .i_idle_conn  (idle_conn),
      .i_block_valid(block_valid),
      .i_block_conn (block_conn),
      .i_block      (block),
      .o_job_valid  (job_valid),
      .i_job_ready  (job_ready),
      .o_job_conn   (job_conn),
      .o_job_bytes  (job_bytes),
      .i_done_valid (done_valid),
      .i_done_conn  (done_conn),
      .i_done_max   (done_max),
      .i_done_used  (done_used),
      .i_fence      (fence),
      .o_fence_ack  (fence_ack[FACK_SCHED]),
      .o_init_done  (sched_init_done)
  );

  // TRANSMIT: SEGMENT BUILDER
  logic build_arvalid;
  logic build_arready;
  logic [AXI_ID_W-1:0] build_arid;
  logic [ADDR_W-1:0] build_araddr;
  logic [7:0] build_arlen;
  logic build_rvalid;
  logic build_rready;
  logic build_ntc_valid;
  logic build_ntc_ready;
  notice_t build_ntc;
  logic tx_tvalid;

  assign o_tx_tvalid = tx_tvalid && i_rst_n;

  ero_tx_build #(
      .CONNS       (CONNS),
      .TXLAND_BYTES(TXLAND_BYTES)
  ) u_tx_build (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg_valid   (cfg_valid),
      .i_cfg         (cfg),
      .i_job_valid   (job_valid),
      .o_job_ready   (job_ready),
      .i_job_conn    (job_conn),
      .i_job_bytes   (job_bytes),
      .o_work_valid  (work_valid),
      .o_work_conn   (work_conn),
      .o_idle_valid  (idle_valid),
      .o_idle_conn   (idle_conn),
      .o_block_valid (block_valid),
      .o_block_conn  (block_conn),
      .o_block       (block),
      .o_done_valid  (done_valid),
      .o_done_conn   (done_conn),
      .o_done_max    (done_max),
      .o_done_used   (done_used),
      .i_ready_valid (ready_valid),
      .i_ready_conn  (ready_conn),
      .i_ready_entry (ready_entry),
      .o_ready_room  (ready_room),
      .o_desc_re     (desc_re),
      .o_desc_entry  (desc_entry),
      .i_desc        (desc),
      .o_pool_hold   (pool_hold),
      .o_pool_re     (pool_re),
      .o_pool_entry  (pool_entry),
      .o_pool_beat   (pool_beat),
      .i_pool_rdata  (pool_rdata),
      .o_retire_valid(retire_valid),
      .i_retire_ready(retire_ready),
      .o_retire_conn (retire_conn),
      .o_retire_entry(retire_entry),
      .o_axi_arvalid (build_arvalid),
      .i_axi_arready (build_arready),
      .o_axi_arid    (build_arid),
      .o_axi_araddr  (build_araddr),
      .o_axi_arlen   (build_arlen),
      .i_axi_rvalid  (build_rvalid),
      .o_axi_rready  (build_rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .o_tx_tvalid   (tx_tvalid),
      .i_tx_tready   (i_tx_tready),
      .o_tx_tdata    (o_tx_tdata),
      .o_tx_tkeep    (o_tx_tkeep),
      .o_tx_tlast    (o_tx_tlast),
      .o_tx_tuser    (o_tx_tuser),
      .o_ntc_valid   (build_ntc_valid),
      .i_ntc_ready   (build_ntc_ready),
      .o_ntc         (build_ntc),
      .o_err_valid   (err_valid[3]),
      .o_err         (err[3]),
      .i_fence       (fence),
      .o_fence_ack   (fence_ack[FACK_BUILD]),
      .o_init_done   (build_init_done)
  );

  // AXI READ CHANNELS
  logic axi_arvalid;
  logic axi_rready;

  assign o_axi_arvalid = axi_arvalid && i_rst_n;
  assign o_axi_rready  = axi_rready && i_rst_n;

  ero_axi_rd_mux u_axi_rd_mux (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_place_arvalid(place_arvalid),
      .o_place_arready(place_arready),
      .i_place_arid   (place_arid),
      .i_place_araddr (place_araddr),
      .i_place_arlen  (place_arlen),
      .o_place_rvalid (place_rvalid),
      .i_place_rready (place_rready),
      .i_build_arvalid(build_arvalid),
      .o_build_arready(build_arready),
      .i_build_arid   (build_arid),
      .i_build_araddr (build_araddr),
      .i_build_arlen  (build_arlen),
      .o_build_rvalid (build_rvalid),
      .i_build_rready (build_rready),
      .o_axi_arvalid  (axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (axi_rready),
      .i_axi_rid      (i_axi_rid)
  );

  assign o_axi_arsize  = 3'd6;
  assign o_axi_arburst = 2'b01;

  logic unused_place_ar;
  assign unused_place_ar = ^{place_arsize_unused, place_arburst_unused};

  // NOTICES
  logic ntc_valid;
  logic ntc_ready;
  notice_t ntc;

  ero_ntc_merge u_ntc_merge (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_intake_valid(intake_ntc_valid),
      .o_intake_ready(intake_ntc_ready),
      .i_intake      (intake_ntc),
      .i_build_valid (build_ntc_valid),
      .o_build_ready (build_ntc_ready),
      .i_build       (build_ntc),
      .o_ntc_valid   (ntc_valid),
      .i_ntc_ready   (ntc_ready),
      .o_ntc         (ntc)
  );

  // CAPSULE PORT
  logic cap_tvalid;

  assign o_cap_tvalid = cap_tvalid && i_rst_n;

  ero_cap_arb u_cap_arb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_place_tvalid(place_cap_tvalid),
      .o_place_tready(place_cap_tready),
      .i_place_tdata (place_cap_tdata),
      .i_place_tkeep (place_cap_tkeep),
      .i_place_tlast (place_cap_tlast),
      .i_place_tuser (place_cap_tuser),
      .i_ntc_valid   (ntc_valid),
      .o_ntc_ready   (ntc_ready),
      .i_ntc         (ntc),
      .o_cap_tvalid  (cap_tvalid),
      .i_cap_tready  (i_cap_tready),
      .o_cap_tdata   (o_cap_tdata),
      .o_cap_tkeep   (o_cap_tkeep),
      .o_cap_tlast   (o_cap_tlast),
      .o_cap_tuser   (o_cap_tuser)
  );

  // CONTROL
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic axil_arready;
  logic axil_rvalid;

  assign o_axil_awready = axil_awready && i_rst_n;
  assign o_axil_wready  = axil_wready && i_rst_n;
  assign o_axil_bvalid  = axil_bvalid && i_rst_n;
  assign o_axil_arready = axil_arready && i_rst_n;
  assign o_axil_rvalid  = axil_rvalid && i_rst_n;

  ero_ctl #(
      .CONNS      (CONNS),
      .CONTEXTS   (CONTEXTS),
      .RXBUF_BYTES(RXBUF_BYTES),
      .ERR_SOURCES(ERR_SOURCES)
  ) u_ctl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(axil_wready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .o_axil_bvalid(axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .o_axil_bresp(o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr(i_axil_araddr),
      .o_axil_rvalid(axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_axil_rdata(o_axil_rdata),
      .o_axil_rresp(o_axil_rresp),
      .o_cfg_valid(cfg_valid),
      .i_cfg_ready(cfg_ready),
      .o_cfg(cfg),
      .o_glb(glb),
      .i_err_valid(err_valid),
      .i_err(err),
      .i_exq_valid(exq_valid),
      .o_exq_ready(exq_ready),
      .i_exq_conn(exq_conn),
      .i_exq_data(exq_data),
      .i_exq_nbytes(exq_nbytes),
      .i_exq_first(exq_first),
      .i_exq_last(exq_last),
      .o_fence(fence),
      .i_fence_ack(fence_ack),
      .i_close_valid(close_valid),
      .i_close_conn(close_conn),
      .i_rxcr_valid(o_rxcr_valid),
      .i_rxcr_ready(i_rxcr_ready),
      .i_rxcr_conn(o_rxcr_data.conn),
      .i_units_init_done(ingress_init_done && parse_init_done && rxbuf_init_done &&
                         place_init_done && intake_init_done && sched_init_done &&
                         build_init_done),
      .o_init_done(init_done),
      .o_irq(o_irq)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rx_closed_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !o_rx_tready);

  a_wr_closed_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !o_wr_tready);

  a_rx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_tvalid && !o_rx_tready |=> i_rx_tvalid && $stable(
      i_rx_tdata
  ) && $stable(
      i_rx_tuser
  ));

  a_cap_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cap_tvalid && !i_cap_tready |=> o_cap_tvalid && $stable(
      o_cap_tdata
  ) && $stable(
      o_cap_tuser
  ));

  a_rxcr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rxcr_valid && !i_rxcr_ready |=> o_rxcr_valid && $stable(
      o_rxcr_data
  ));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));

  a_cfg_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_valid |-> cfg_ready && init_done);

  a_aw_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> {3'd0, o_axi_awaddr[11:6]} + {1'b0, o_axi_awlen} < 9'd64);
`endif

endmodule
