// Register block with its configuration bus shown as the units take it, data only with valid.
module fv_ero_ctl_bus
  import ero_pkg::*;
  import ero_ctl_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    parameter int RXBUF_BYTES = 262144,
    localparam int ERR_SOURCES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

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

    output logic     o_cfg_valid,
    input  logic     i_cfg_ready,
    output cfg_wr_t  o_cfg_seen,   // o_cfg while o_cfg_valid is high, else zero
    output glb_cfg_t o_glb,

    input logic [ERR_SOURCES-1:0] i_err_valid,
    input err_t [ERR_SOURCES-1:0] i_err,

    input  logic                 i_exq_valid,
    output logic                 o_exq_ready,
    input  logic [CONN_ID_W-1:0] i_exq_conn,
    input  logic [   BEAT_W-1:0] i_exq_data,
    input  logic [ NBYTES_W-1:0] i_exq_nbytes,
    input  logic                 i_exq_first,
    input  logic                 i_exq_last,

    output fence_cmd_t                  o_fence,
    input  logic       [FENCE_ACKS-1:0] i_fence_ack,
    input  logic                        i_close_valid,
    input  logic       [ CONN_ID_W-1:0] i_close_conn,

    input logic                 i_rxcr_valid,
    input logic                 i_rxcr_ready,
    input logic [CONN_ID_W-1:0] i_rxcr_conn,

    input  logic i_units_init_done,
    output logic o_init_done,
    output logic o_irq
);

  err_t err[ERR_SOURCES];
  cfg_wr_t cfg;

  always_comb begin
    for (int source = 0; source < ERR_SOURCES; source++) begin
      err[source] = i_err[source];
    end
  end

  ero_ctl #(
      .CONNS      (CONNS),
      .CONTEXTS   (CONTEXTS),
      .RXBUF_BYTES(RXBUF_BYTES),
      .ERR_SOURCES(ERR_SOURCES)
  ) u_ctl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (o_axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (o_axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (o_axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (o_axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (o_axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .o_axil_rvalid    (o_axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .o_cfg_valid      (o_cfg_valid),
      .i_cfg_ready      (i_cfg_ready),
      .o_cfg            (cfg),
      .o_glb            (o_glb),
      .i_err_valid      (i_err_valid),
      .i_err            (err),
      .i_exq_valid      (i_exq_valid),
      .o_exq_ready      (o_exq_ready),
      .i_exq_conn       (i_exq_conn),
      .i_exq_data       (i_exq_data),
      .i_exq_nbytes     (i_exq_nbytes),
      .i_exq_first      (i_exq_first),
      .i_exq_last       (i_exq_last),
      .o_fence          (o_fence),
      .i_fence_ack      (i_fence_ack),
      .i_close_valid    (i_close_valid),
      .i_close_conn     (i_close_conn),
      .i_rxcr_valid     (i_rxcr_valid),
      .i_rxcr_ready     (i_rxcr_ready),
      .i_rxcr_conn      (i_rxcr_conn),
      .i_units_init_done(i_units_init_done),
      .o_init_done      (o_init_done),
      .o_irq            (o_irq)
  );

  assign o_cfg_seen = o_cfg_valid ? cfg : '0;

endmodule
