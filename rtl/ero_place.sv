// Placement unit: drains the receive buffer into host memory, capsules and exceptions.
module ero_place
  import ero_pkg::*;
  import ero_place_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    parameter int HOLD_SLOTS = 32,
    parameter int DATA_BEATS = 128,
    parameter int EXQ_DEPTH = 64,
    parameter int CTL_READ_MAX = 256,
    localparam int CONN_W = $clog2(CONNS),
    localparam int INDEX_W = $clog2(CONTEXTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Drain side of the receive buffer
    input  logic         [    CONNS-1:0] i_rdy_data,
    input  logic         [    CONNS-1:0] i_rdy_ctl,
    output logic                         o_stat_valid,
    output logic         [CONN_ID_W-1:0] o_stat_conn,
    input  logic                         i_stat_valid,
    input  rxb_stat_t                    i_stat,
    output logic                         o_rd_valid,
    input  logic                         i_rd_ready,
    output rxb_rd_req_t                  o_rd,
    input  logic                         i_rd_valid,
    output logic                         o_rd_ready,
    input  rxb_rd_beat_t                 i_rd,
    output logic                         o_need_valid,
    output rxb_need_t                    o_need,

    // AXI4 write manager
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

    // AXI4 read manager for extent lists
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [  ADDR_W-1:0] o_axi_araddr,
    output logic [         7:0] o_axi_arlen,
    output logic [         2:0] o_axi_arsize,
    output logic [         1:0] o_axi_arburst,
    input  logic                i_axi_rvalid,
    output logic                o_axi_rready,
    input  logic [AXI_ID_W-1:0] i_axi_rid,
    input  logic [  BEAT_W-1:0] i_axi_rdata,
    input  logic [         1:0] i_axi_rresp,
    input  logic                i_axi_rlast,

    // Context setup
    input  logic       i_ctx_valid,
    output logic       o_ctx_ready,
    input  ctx_setup_t i_ctx,
    output logic       o_ctx_done,

    // Capsule stream
    output logic                       o_cap_tvalid,
    input  logic                       i_cap_tready,
    output logic      [    BEAT_W-1:0] o_cap_tdata,
    output logic      [BEAT_BYTES-1:0] o_cap_tkeep,
    output logic                       o_cap_tlast,
    output cap_user_t                  o_cap_tuser,

    // Exception queue
    output logic                 o_exq_valid,
    input  logic                 i_exq_ready,
    output logic [CONN_ID_W-1:0] o_exq_conn,
    output logic [   BEAT_W-1:0] o_exq_data,
    output logic [ NBYTES_W-1:0] o_exq_nbytes,
    output logic                 o_exq_first,
    output logic                 o_exq_last,

    // Configuration and errors
    input  logic       i_cfg_valid,
    input  cfg_wr_t    i_cfg,
    input  glb_cfg_t   i_glb,
    output logic       o_err_valid,
    output err_t       o_err,
    // Fence bus
    input  fence_cmd_t i_fence,
    output logic       o_fence_ack,

    output logic o_init_done
);

  function automatic logic [CONN_ID_W-1:0] wide_conn(input logic [CONN_W-1:0] narrow);
    logic [CONN_ID_W-1:0] wide;
    wide = '0;
    wide[CONN_W-1:0] = narrow;
    return wide;
  endfunction

  localparam int BANK_DEPTH = CONTEXTS / 4;
  localparam int SWEEP = (CONNS > BANK_DEPTH) ? CONNS : BANK_DEPTH;
  localparam int SWEEP_W = $clog2(SWEEP + 1);
  localparam int CTL_BEATS = 12;
  localparam int CPLAN_DEPTH = 8;
  localparam int EXQ_W = $clog2(EXQ_DEPTH + 1);

  // INIT SWEEP
  logic [SWEEP_W-1:0] sweep_r;
  logic sweeping_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
      sweeping_r <= 1'b1;
      o_init_done <= 1'b0;
    end else begin
      if (sweeping_r) begin
        sweep_r <= sweep_r + 1'b1;
        if (sweep_r == SWEEP_W'(SWEEP - 1)) begin
          sweeping_r <= 1'b0;
        end
      end
      o_init_done <= !sweeping_r;
    end
  end

  // SIGNALS BETWEEN SUBMODULES
  logic fresh_valid;
  logic [CONN_W-1:0] fresh_conn;
  logic flush_valid;
  logic [CONN_W-1:0] flush_conn;
  logic [CONNS-1:0] inactive;
  logic [7:0] pend_valid;
  logic [7:0][INDEX_W-1:0] pend_index;
  logic [CONN_W-1:0] stat_conn;

  logic ctl_beat_valid;
  rxb_rd_beat_t ctl_beat;
  logic ctl_beat_pop;
  logic data_beat_valid;
  rxb_rd_beat_t data_beat;
  logic data_beat_pop;

  logic plan_fault_valid;
  logic [CONN_W-1:0] plan_fault_conn;
  logic ext_fault_valid;
  logic [CONN_W-1:0] ext_fault_conn;
  logic ext_set_valid;
  logic [CONN_W-1:0] ext_set_conn;
  logic ext_clear_valid;
  logic [CONN_W-1:0] ext_clear_conn;
  logic cap_set_valid;
  logic [CONN_W-1:0] cap_set_conn;
  logic cap_clear_valid;
  logic [CONN_W-1:0] cap_clear_conn;

  logic [HOLD_SLOTS-1:0] hold_valid;
  logic [HOLD_SLOTS-1:0][CONN_W-1:0] hold_conn;
  logic [EXQ_W-1:0] exq_count;
  logic exq_release_valid;
  logic [RESERVE_W-1:0] exq_release;

  logic cplan_valid;
  logic cplan_ready;
  cplan_t cplan;
  logic [3:0] cplan_free;
  logic cstate_wr_valid;
  logic cstate_wr_ready;
  logic [CONN_W-1:0] cstate_wr_conn;
  cstate_t cstate_wr;

  logic dpick_valid;
  dpick_t dpick;
  logic [2:0] dpick_free;
  logic drd_valid;
  logic drd_ready;
  read_t drd;
  logic [1:0] dstate_wr_valid;
  logic [1:0] dstate_wr_ready;
  logic [1:0][CONN_W-1:0] dstate_wr_conn;
  dstate_t [1:0] dstate_wr;
  logic [2:0] dbusy_clear_valid;
  logic [2:0][CONN_W-1:0] dbusy_clear_conn;
  logic ctl_rd_valid;
  logic ctl_rd_ready;
  rxb_rd_req_t ctl_rd;
  logic ctl_coming;
  logic ctl_soon;
  logic [1:0] need_valid;
  logic [1:0] need_ready;
  rxb_need_t [1:0] need;

  logic ctx_rd_valid;
  logic [INDEX_W-1:0] ctx_rd_index;
  cursor_t plan_cursor;
  extent_t [3:0] plan_extents;
  ctx_id_t plan_id;
  logic cursor_wr_valid;
  logic [INDEX_W-1:0] cursor_wr_index;
  cursor_t cursor_wr;
  logic seq_wr_valid;
  logic [INDEX_W-1:0] seq_wr_index;
  ctx_seq_t seq_wr;
  logic plan_fail_valid;
  logic plan_fail_ready;
  logic [INDEX_W-1:0] plan_fail_index;

  logic [CONN_W-1:0] id_conn;
  logic id_has;
  logic [WRITE_ID_W-1:0] id_index;
  logic [WRITE_ID_W-1:0] id_free;
  logic [WRITE_ID_W:0] id_total;
  logic id_use_valid;
  logic [WRITE_ID_W-1:0] id_use_index;
  logic [CONN_W-1:0] id_use_conn;
  logic [SEQ_W-1:0] id_use_seq;
  logic [TAG_W-1:0] id_use_tag;

  logic wplan_valid;
  logic wplan_ready;
  wplan_t wplan;
  logic aw_valid;
  logic aw_ready;
  aw_t aw;

  logic fetch_valid;
  logic fetch_ready;
  fetch_t fetch;
  logic ext_wr_valid;
  logic ext_wr_ready;
  logic [INDEX_W-1:0] ext_wr_index;
  extent_t [3:0] ext_wr;

  logic wr_fail_valid;
  logic wr_fail_ready;
  logic [INDEX_W-1:0] wr_fail_index;
  logic wr_done_valid;
  logic [INDEX_W-1:0] wr_done_index;
  logic drained_valid;
  logic drained_ready;
  logic [CONN_W-1:0] drained_conn;
  logic [COUNT_W-1:0] drained;
  logic cmpl_valid;
  logic cmpl_ready;
  cmpl_t cmpl;
  logic event_valid;
  logic [CONN_W-1:0] event_conn;
  logic bfail_valid;
  logic [INDEX_W-1:0] bfail_index;
  logic bevent_valid;
  logic [CONN_W-1:0] bevent_conn;

  logic unpack_valid;
  logic unpack_ready;
  unpack_out_t unpack_out;
  logic look_re;
  logic [1:0][15:0] look_tag;
  logic [1:0][INDEX_W-1:0] look_index;
  ctx_id_t [1:0] look_id;
  logic [1:0] look_failed;
  logic [1:0] look_done;
  ctx_seq_t [1:0] look_seq;
  logic [CONN_W-1:0] look_conn;
  logic look_has;
  logic [SEQ_W-1:0] look_done_seq;
  logic [SEQ_W-1:0] look_issue_seq;
  logic eval_valid;
  logic [INDEX_W-1:0] eval_index;
  ctx_id_t eval_id;
  logic eval_failed;
  logic eval_done;
  ctx_seq_t eval_seq;
  logic [CONN_W-1:0] eval_conn;
  logic eval_has;
  logic [SEQ_W-1:0] eval_done_seq;
  logic [SEQ_W-1:0] eval_issue_seq;
  logic [2:0] close_valid;
  logic busy_index_valid;
  logic [INDEX_W-1:0] busy_index;
  logic freeze_valid;
  logic [INDEX_W-1:0] freeze_index;
  logic [2:0][INDEX_W-1:0] close_index;

  logic mark_valid;
  logic [CONN_W-1:0] mark_conn;
  logic [CONNS-1:0] fenced;
  logic [CONNS-1:0] conn_busy;
  logic [CONNS-1:0] ext_pending;
  logic [1:0] stage_valid;
  logic [1:0][CONN_W-1:0] stage_conn;
  logic plan_done;
  logic [2:0] finish_count;
  logic finish_pop;
  logic [CONN_W-1:0] writes_conn;
  logic writes_out;
  logic [3:0] id_we;
  logic [3:0][$clog2(BANK_DEPTH)-1:0] id_waddr;
  ctx_id_t [3:0] id_wdata;
  logic [3:0] sweep_clear;
  logic [$clog2(BANK_DEPTH)-1:0] sweep_row;

  logic plan_err_valid;
  logic plan_err_ready;
  err_t plan_err;
  logic wr_err_valid;
  logic wr_err_ready;
  err_t wr_err;
  logic ext_err_valid;
  logic ext_err_ready;
  err_t ext_err;

  assign o_stat_conn   = wide_conn(stat_conn);
  assign look_index[0] = look_tag[0][INDEX_W-1:0];
  assign look_index[1] = look_tag[1][INDEX_W-1:0];

  // PICK
  ero_place_pick #(
      .CONNS       (CONNS),
      .HOLD_SLOTS  (HOLD_SLOTS),
      .CTL_BEATS   (CTL_BEATS),
      .EXQ_DEPTH   (EXQ_DEPTH),
      .CTL_READ_MAX(CTL_READ_MAX)
  ) u_pick (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (o_init_done),
      .i_glb              (i_glb),
      .i_init_valid       (sweeping_r && sweep_r < SWEEP_W'(CONNS)),
      .i_init_index       (CONN_W'(sweep_r)),
      .i_cfg_valid        (i_cfg_valid && o_init_done),
      .i_cfg              (i_cfg),
      .o_fresh_valid      (fresh_valid),
      .o_fresh_conn       (fresh_conn),
      .o_flush_valid      (flush_valid),
      .o_flush_conn       (flush_conn),
      .o_inactive         (inactive),
      .i_mark_valid       (mark_valid),
      .i_mark_conn        (mark_conn),
      .o_fenced           (fenced),
      .o_busy             (conn_busy),
      .o_ext_pending      (ext_pending),
      .o_stage_valid      (stage_valid),
      .o_stage_conn       (stage_conn),
      .i_rdy_data         (i_rdy_data),
      .i_rdy_ctl          (i_rdy_ctl),
      .o_stat_valid       (o_stat_valid),
      .o_stat_conn        (stat_conn),
      .i_stat_valid       (i_stat_valid),
      .i_stat             (i_stat),
      .o_need_valid       (o_need_valid),
      .o_need             (o_need),
      .o_ctl_rd_valid     (ctl_rd_valid),
      .i_ctl_rd_ready     (ctl_rd_ready),
      .o_ctl_rd           (ctl_rd),
      .o_ctl_coming       (ctl_coming),
      .o_ctl_soon         (ctl_soon),
      .i_ctl_beat_pop     (ctl_beat_pop),
      .i_fault_valid      ({ext_fault_valid, plan_fault_valid}),
      .i_fault_conn       ({ext_fault_conn, plan_fault_conn}),
      .i_ext_set_valid    (ext_set_valid),
      .i_ext_set_conn     (ext_set_conn),
      .i_ext_clear_valid  (ext_clear_valid),
      .i_ext_clear_conn   (ext_clear_conn),
      .i_cap_set_valid    (cap_set_valid),
      .i_cap_set_conn     (cap_set_conn),
      .i_cap_clear_valid  (cap_clear_valid),
      .i_cap_clear_conn   (cap_clear_conn),
      .i_hold_valid       (hold_valid),
      .i_hold_conn        (hold_conn),
      .i_exq_count        (exq_count),
      .i_exq_release_valid(exq_release_valid),
      .i_exq_release      (exq_release),
      .o_cplan_valid      (cplan_valid),
      .i_cplan_ready      (cplan_ready),
      .o_cplan            (cplan),
      .i_cplan_free       (cplan_free),
      .i_cstate_wr_valid  (cstate_wr_valid),
      .o_cstate_wr_ready  (cstate_wr_ready),
      .i_cstate_wr_conn   (cstate_wr_conn),
      .i_cstate_wr        (cstate_wr),
      .o_dpick_valid      (dpick_valid),
      .o_dpick            (dpick),
      .i_dpick_free       (dpick_free),
      .i_dstate_wr_valid  (dstate_wr_valid),
      .o_dstate_wr_ready  (dstate_wr_ready),
      .i_dstate_wr_conn   (dstate_wr_conn),
      .i_dstate_wr        (dstate_wr),
      .i_dbusy_clear_valid(dbusy_clear_valid),
      .i_dbusy_clear_conn (dbusy_clear_conn),
      .i_need_valid       (need_valid),
      .o_need_ready       (need_ready),
      .i_need             (need)
  );

  // DATA PLANNER
  ero_place_plan #(
      .CONNS     (CONNS),
      .CONTEXTS  (CONTEXTS),
      .DATA_BEATS(DATA_BEATS)
  ) u_plan (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_glb             (i_glb),
      .i_fenced          (fenced),
      .i_dpick_valid     (dpick_valid),
      .i_dpick           (dpick),
      .o_dpick_free      (dpick_free),
      .o_ctx_rd_valid    (ctx_rd_valid),
      .o_ctx_rd_index    (ctx_rd_index),
      .i_cursor          (plan_cursor),
      .i_extents         (plan_extents),
      .i_id              (plan_id),
      .o_cursor_wr_valid (cursor_wr_valid),
      .o_cursor_wr_index (cursor_wr_index),
      .o_cursor_wr       (cursor_wr),
      .o_seq_wr_valid    (seq_wr_valid),
      .o_seq_wr_index    (seq_wr_index),
      .o_seq_wr          (seq_wr),
      .o_fail_valid      (plan_fail_valid),
      .i_fail_ready      (plan_fail_ready),
      .o_fail_index      (plan_fail_index),
      .o_id_conn         (id_conn),
      .i_id_has          (id_has),
      .i_id_index        (id_index),
      .i_id_free         (id_free),
      .i_id_total        (id_total),
      .o_id_use_valid    (id_use_valid),
      .o_id_use_index    (id_use_index),
      .o_id_use_conn     (id_use_conn),
      .o_id_use_seq      (id_use_seq),
      .o_id_use_tag      (id_use_tag),
      .o_wplan_valid     (wplan_valid),
      .i_wplan_ready     (wplan_ready),
      .o_wplan           (wplan),
      .o_aw_valid        (aw_valid),
      .i_aw_ready        (aw_ready),
      .o_aw              (aw),
      .i_data_beat_pop   (data_beat_pop),
      .o_drd_valid       (drd_valid),
      .i_drd_ready       (drd_ready),
      .o_drd             (drd),
      .o_dstate_wr_valid (dstate_wr_valid[0]),
      .i_dstate_wr_ready (dstate_wr_ready[0]),
      .o_dstate_wr_conn  (dstate_wr_conn[0]),
      .o_dstate_wr       (dstate_wr[0]),
      .o_busy_clear_valid(dbusy_clear_valid[0]),
      .o_busy_clear_conn (dbusy_clear_conn[0]),
      .o_need_valid      (need_valid[0]),
      .o_need            (need[0]),
      .o_ext_set_valid   (ext_set_valid),
      .o_ext_set_conn    (ext_set_conn),
      .o_fault_valid     (plan_fault_valid),
      .o_fault_conn      (plan_fault_conn),
      .i_close_valid     (close_valid),
      .i_close_index     (close_index),
      .o_busy_index_valid(busy_index_valid),
      .o_busy_index      (busy_index),
      .i_freeze_valid    (freeze_valid),
      .i_freeze_index    (freeze_index),
      .o_fetch_valid     (fetch_valid),
      .i_fetch_ready     (fetch_ready),
      .o_fetch           (fetch),
      .o_err_valid       (plan_err_valid),
      .i_err_ready       (plan_err_ready),
      .o_err             (plan_err)
  );

  // WRITE ENGINE
  ero_place_wr #(
      .CONNS     (CONNS),
      .CONTEXTS  (CONTEXTS),
      .DATA_BEATS(DATA_BEATS)
  ) u_wr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_glb             (i_glb),
      .i_beat_valid      (data_beat_valid),
      .i_beat            (data_beat),
      .o_beat_pop        (data_beat_pop),
      .i_wplan_valid     (wplan_valid),
      .o_wplan_ready     (wplan_ready),
      .i_wplan           (wplan),
      .i_aw_valid        (aw_valid),
      .o_aw_ready        (aw_ready),
      .i_aw              (aw),
      .o_axi_awvalid     (o_axi_awvalid),
      .i_axi_awready     (i_axi_awready),
      .o_axi_awid        (o_axi_awid),
      .o_axi_awaddr      (o_axi_awaddr),
      .o_axi_awlen       (o_axi_awlen),
      .o_axi_awsize      (o_axi_awsize),
      .o_axi_awburst     (o_axi_awburst),
      .o_axi_wvalid      (o_axi_wvalid),
      .i_axi_wready      (i_axi_wready),
      .o_axi_wdata       (o_axi_wdata),
      .o_axi_wstrb       (o_axi_wstrb),
      .o_axi_wlast       (o_axi_wlast),
      .o_dstate_wr_valid (dstate_wr_valid[1]),
      .i_dstate_wr_ready (dstate_wr_ready[1]),
      .o_dstate_wr_conn  (dstate_wr_conn[1]),
      .o_dstate_wr       (dstate_wr[1]),
      .o_busy_clear_valid(dbusy_clear_valid[1]),
      .o_busy_clear_conn (dbusy_clear_conn[1]),
      .o_need_valid      (need_valid[1]),
      .i_need_ready      (need_ready[1]),
      .o_need            (need[1]),
      .o_fail_valid      (wr_fail_valid),
      .i_fail_ready      (wr_fail_ready),
      .o_fail_index      (wr_fail_index),
      .o_done_valid      (wr_done_valid),
      .o_done_index      (wr_done_index),
      .o_drained_valid   (drained_valid),
      .i_drained_ready   (drained_ready),
      .o_drained_conn    (drained_conn),
      .o_drained         (drained),
      .o_cmpl_valid      (cmpl_valid),
      .i_cmpl_ready      (cmpl_ready),
      .o_cmpl            (cmpl),
      .o_event_valid     (event_valid),
      .o_event_conn      (event_conn),
      .o_plan_done       (plan_done),
      .o_finish_count    (finish_count),
      .o_finish_pop      (finish_pop)
  );

  // READ ISSUE
  ero_place_issue #(
      .CONNS(CONNS)
  ) u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ctl_valid       (ctl_rd_valid),
      .o_ctl_ready       (ctl_rd_ready),
      .i_ctl             (ctl_rd),
      .i_ctl_coming      (ctl_coming),
      .i_ctl_soon        (ctl_soon),
      .i_data_valid      (drd_valid),
      .o_data_ready      (drd_ready),
      .i_data            (drd),
      .o_rd_valid        (o_rd_valid),
      .i_rd_ready        (i_rd_ready),
      .o_rd              (o_rd),
      .i_rd_valid        (i_rd_valid),
      .o_rd_ready        (o_rd_ready),
      .i_rd              (i_rd),
      .o_ctl_beat_valid  (ctl_beat_valid),
      .o_ctl_beat        (ctl_beat),
      .o_data_beat_valid (data_beat_valid),
      .o_data_beat       (data_beat),
      .o_busy_clear_valid(dbusy_clear_valid[2]),
      .o_busy_clear_conn (dbusy_clear_conn[2])
  );

  // WRITE IDS
  ero_place_ids #(
      .CONNS   (CONNS),
      .CONTEXTS(CONTEXTS)
  ) u_ids (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_glb            (i_glb),
      .i_axi_bvalid     (i_axi_bvalid),
      .o_axi_bready     (o_axi_bready),
      .i_axi_bid        (i_axi_bid),
      .i_axi_bresp      (i_axi_bresp),
      .i_id_conn        (id_conn),
      .o_id_has         (id_has),
      .o_id_index       (id_index),
      .o_id_free        (id_free),
      .o_id_total       (id_total),
      .i_id_use_valid   (id_use_valid),
      .i_id_use_index   (id_use_index),
      .i_id_use_conn    (id_use_conn),
      .i_id_use_seq     (id_use_seq),
      .i_id_use_tag     (id_use_tag),
      .i_eval_conn      (eval_conn),
      .o_eval_has       (eval_has),
      .o_eval_done_seq  (eval_done_seq),
      .o_eval_issue_seq (eval_issue_seq),
      .i_look_conn      (look_conn),
      .o_look_has       (look_has),
      .o_look_done_seq  (look_done_seq),
      .o_look_issue_seq (look_issue_seq),
      .i_fence_conn     (writes_conn),
      .o_fence_writes   (writes_out),
      .o_cap_set_valid  (cap_set_valid),
      .o_cap_set_conn   (cap_set_conn),
      .o_cap_clear_valid(cap_clear_valid),
      .o_cap_clear_conn (cap_clear_conn),
      .o_bfail_valid    (bfail_valid),
      .o_bfail_index    (bfail_index),
      .o_bevent_valid   (bevent_valid),
      .o_bevent_conn    (bevent_conn),
      .o_err_valid      (wr_err_valid),
      .i_err_ready      (wr_err_ready),
      .o_err            (wr_err)
  );

  // EXTENT FETCH
  ero_place_ext #(
      .CONNS   (CONNS),
      .CONTEXTS(CONTEXTS)
  ) u_ext (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fetch_valid (fetch_valid),
      .o_fetch_ready (fetch_ready),
      .i_fetch       (fetch),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .o_ext_wr_valid(ext_wr_valid),
      .i_ext_wr_ready(ext_wr_ready),
      .o_ext_wr_index(ext_wr_index),
      .o_ext_wr      (ext_wr),
      .o_pend_valid  (pend_valid),
      .o_pend_index  (pend_index),
      .o_clear_valid (ext_clear_valid),
      .o_clear_conn  (ext_clear_conn),
      .o_fault_valid (ext_fault_valid),
      .o_fault_conn  (ext_fault_conn),
      .o_err_valid   (ext_err_valid),
      .i_err_ready   (ext_err_ready),
      .o_err         (ext_err)
  );

  // CONTEXT TABLE
  ero_place_ctx #(
      .CONTEXTS(CONTEXTS)
  ) u_ctx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_run            (o_init_done),
      .i_init_valid     (sweeping_r && sweep_r < SWEEP_W'(BANK_DEPTH)),
      .i_init_index     ($clog2(BANK_DEPTH)'(sweep_r)),
      .i_sweep_clear    (sweep_clear),
      .i_sweep_row      (sweep_row),
      .o_id_we          (id_we),
      .o_id_waddr       (id_waddr),
      .o_id_wdata       (id_wdata),
      .i_ctx_valid      (i_ctx_valid),
      .o_ctx_ready      (o_ctx_ready),
      .i_ctx            (i_ctx),
      .o_ctx_done       (o_ctx_done),
      .i_plan_rd_valid  (ctx_rd_valid),
      .i_plan_rd_index  (ctx_rd_index),
      .o_plan_cursor    (plan_cursor),
      .o_plan_extents   (plan_extents),
      .o_plan_id        (plan_id),
      .i_plan_wr_valid  (cursor_wr_valid),
      .i_plan_wr_index  (cursor_wr_index),
      .i_plan_cursor    (cursor_wr),
      .i_seq_wr_valid   (seq_wr_valid),
      .i_seq_wr_index   (seq_wr_index),
      .i_seq_wr         (seq_wr),
      .i_plan_fail_valid(plan_fail_valid),
      .o_plan_fail_ready(plan_fail_ready),
      .i_plan_fail_index(plan_fail_index),
      .i_wr_fail_valid  (wr_fail_valid),
      .o_wr_fail_ready  (wr_fail_ready),
      .i_wr_fail_index  (wr_fail_index),
      .i_wr_done_valid  (wr_done_valid),
      .i_wr_done_index  (wr_done_index),
      .i_b_fail_valid   (bfail_valid),
      .i_b_fail_index   (bfail_index),
      .i_ext_wr_valid   (ext_wr_valid),
      .o_ext_wr_ready   (ext_wr_ready),
      .i_ext_wr_index   (ext_wr_index),
      .i_ext_wr         (ext_wr),
      .i_look_re        (look_re),
      .i_look_index     (look_index),
      .o_look_id        (look_id),
      .o_look_failed    (look_failed),
      .o_look_done      (look_done),
      .o_look_seq       (look_seq),
      .i_eval_valid     (eval_valid),
      .i_eval_index     (eval_index),
      .o_eval_id        (eval_id),
      .o_eval_failed    (eval_failed),
      .o_eval_done      (eval_done),
      .o_eval_seq       (eval_seq),
      .i_close_valid    (close_valid),
      .i_close_index    (close_index)
  );

  // CONTROL LIST
  ero_place_unpack #(
      .CONNS      (CONNS),
      .CTL_BEATS  (CTL_BEATS),
      .CPLAN_DEPTH(CPLAN_DEPTH),
      .EXQ_DEPTH  (EXQ_DEPTH)
  ) u_unpack (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_beat_valid       (ctl_beat_valid),
      .i_beat             (ctl_beat),
      .o_beat_pop         (ctl_beat_pop),
      .i_cplan_valid      (cplan_valid),
      .o_cplan_ready      (cplan_ready),
      .i_cplan            (cplan),
      .o_cplan_free       (cplan_free),
      .o_cstate_wr_valid  (cstate_wr_valid),
      .i_cstate_wr_ready  (cstate_wr_ready),
      .o_cstate_wr_conn   (cstate_wr_conn),
      .o_cstate_wr        (cstate_wr),
      .o_out_valid        (unpack_valid),
      .i_out_ready        (unpack_ready),
      .o_out              (unpack_out),
      .o_look_tag         (look_tag),
      .i_fenced           (fenced),
      .o_exq_valid        (o_exq_valid),
      .i_exq_ready        (i_exq_ready),
      .o_exq_conn         (o_exq_conn),
      .o_exq_data         (o_exq_data),
      .o_exq_nbytes       (o_exq_nbytes),
      .o_exq_first        (o_exq_first),
      .o_exq_last         (o_exq_last),
      .o_exq_count        (exq_count),
      .o_exq_release_valid(exq_release_valid),
      .o_exq_release      (exq_release)
  );

  ero_place_cap #(
      .CONNS     (CONNS),
      .CONTEXTS  (CONTEXTS),
      .HOLD_SLOTS(HOLD_SLOTS)
  ) u_cap (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_in_valid           (unpack_valid),
      .o_in_ready           (unpack_ready),
      .i_in                 (unpack_out),
      .o_look_re            (look_re),
      .i_look_id            (look_id),
      .i_look_failed        (look_failed),
      .i_look_done          (look_done),
      .i_look_seq           (look_seq),
      .o_look_conn          (look_conn),
      .i_look_has           (look_has),
      .i_look_done_seq      (look_done_seq),
      .i_look_issue_seq     (look_issue_seq),
      .i_cmpl_valid         (cmpl_valid),
      .o_cmpl_ready         (cmpl_ready),
      .i_cmpl               (cmpl),
      .i_event_valid        ({ext_clear_valid, bevent_valid, event_valid}),
      .i_event_conn         ({ext_clear_conn, bevent_conn, event_conn}),
      .i_flush_valid        ({mark_valid, ext_fault_valid, plan_fault_valid, flush_valid}),
      .i_flush_conn         ({mark_conn, ext_fault_conn, plan_fault_conn, flush_conn}),
      .i_inactive           (inactive),
      .i_fenced             (fenced),
      .i_sweep_banks        (sweep_clear),
      .i_pend_valid         (pend_valid),
      .i_pend_index         (pend_index),
      .i_wr_issue_valid     (id_use_valid),
      .i_wr_issue_index     (id_use_tag[INDEX_W-1:0]),
      .i_busy_index_valid   (busy_index_valid),
      .i_busy_index         (busy_index),
      .o_freeze_valid       (freeze_valid),
      .o_freeze_index       (freeze_index),
      .o_eval_valid         (eval_valid),
      .o_eval_index         (eval_index),
      .i_eval_id            (eval_id),
      .i_eval_failed        (eval_failed),
      .i_eval_done          (eval_done),
      .i_eval_seq           (eval_seq),
      .o_eval_conn          (eval_conn),
      .i_eval_has           (eval_has),
      .i_eval_done_seq      (eval_done_seq),
      .i_eval_issue_seq     (eval_issue_seq),
      .o_close_valid        (close_valid),
      .o_close_index        (close_index),
      .i_drained_clear_valid((sweeping_r && sweep_r < SWEEP_W'(CONNS)) || fresh_valid),
      .i_drained_clear_conn (sweeping_r ? CONN_W'(sweep_r) : fresh_conn),
      .i_drained_valid      (drained_valid),
      .o_drained_ready      (drained_ready),
      .i_drained_conn       (drained_conn),
      .i_drained            (drained),
      .o_hold_valid         (hold_valid),
      .o_hold_conn          (hold_conn),
      .o_cap_tvalid         (o_cap_tvalid),
      .i_cap_tready         (i_cap_tready),
      .o_cap_tdata          (o_cap_tdata),
      .o_cap_tkeep          (o_cap_tkeep),
      .o_cap_tlast          (o_cap_tlast),
      .o_cap_tuser          (o_cap_tuser)
  );

  logic unused_need_ready;

  assign unused_need_ready = need_ready[0];

  // ERRORS
  // Write responses go first, then extent reads, then the planner. Each source waits for its
  // turn.
  assign wr_err_ready = 1'b1;
  assign ext_err_ready = !wr_err_valid;
  assign plan_err_ready = !wr_err_valid && !ext_err_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= wr_err_valid || ext_err_valid || plan_err_valid;
    end
    o_err <= wr_err_valid ? wr_err : ext_err_valid ? ext_err : plan_err;
  end

  // FENCE
  ero_place_fence #(
      .CONNS   (CONNS),
      .CONTEXTS(CONTEXTS)
  ) u_fence (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fence       (i_fence),
      .o_fence_ack   (o_fence_ack),
      .o_mark_valid  (mark_valid),
      .o_mark_conn   (mark_conn),
      .i_fenced      (fenced),
      .i_busy        (conn_busy),
      .i_ext_pending (ext_pending),
      .i_stage_valid (stage_valid),
      .i_stage_conn  (stage_conn),
      .i_plan_push   (wplan_valid && wplan_ready),
      .i_plan_done   (plan_done),
      .i_finish_count(finish_count),
      .i_finish_pop  (finish_pop),
      .i_w_valid     (o_axi_wvalid),
      .i_w_ready     (i_axi_wready),
      .o_writes_conn (writes_conn),
      .i_writes_out  (writes_out),
      .i_id_we       (id_we),
      .i_id_waddr    (id_waddr),
      .i_id_wdata    (id_wdata),
      .o_sweep_clear (sweep_clear),
      .o_sweep_row   (sweep_row)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_traffic_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_init_done |-> !o_rd_valid && !o_axi_awvalid && !o_axi_arvalid && !o_cap_tvalid &&
      !o_exq_valid && !o_ctx_ready && !o_stat_valid);

  a_axi_fixed_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_axi_awvalid |-> o_axi_awsize == 3'd6 && o_axi_awburst == 2'b01) and
      (o_axi_arvalid |-> o_axi_arsize == 3'd6 && o_axi_arburst == 2'b01 && o_axi_arid < 6'd4));

  a_error_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> !$isunknown(o_err));
`endif

endmodule
