// AXI write engine: lane rotation and record ends.
module ero_place_wr
  import ero_pkg::*;
  import ero_place_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    parameter int DATA_BEATS = 128,
    localparam int CONN_W = $clog2(CONNS),
    localparam int INDEX_W = $clog2(CONTEXTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input glb_cfg_t i_glb,

    // Data list beats and plans
    input  logic         i_beat_valid,
    input  rxb_rd_beat_t i_beat,
    output logic         o_beat_pop,
    input  logic         i_wplan_valid,
    output logic         o_wplan_ready,
    input  wplan_t       i_wplan,
    input  logic         i_aw_valid,
    output logic         o_aw_ready,
    input  aw_t          i_aw,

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

    // Descriptor results towards the pick stage
    output logic                   o_dstate_wr_valid,
    input  logic                   i_dstate_wr_ready,
    output logic      [CONN_W-1:0] o_dstate_wr_conn,
    output dstate_t                o_dstate_wr,
    output logic                   o_busy_clear_valid,
    output logic      [CONN_W-1:0] o_busy_clear_conn,
    output logic                   o_need_valid,
    input  logic                   i_need_ready,
    output rxb_need_t              o_need,

    // Record ends
    output logic                o_fail_valid,
    input  logic                i_fail_ready,
    output logic  [INDEX_W-1:0] o_fail_index,
    output logic                o_done_valid,
    output logic  [INDEX_W-1:0] o_done_index,
    output logic                o_drained_valid,
    input  logic                i_drained_ready,
    output logic  [ CONN_W-1:0] o_drained_conn,
    output logic  [COUNT_W-1:0] o_drained,
    output logic                o_cmpl_valid,
    input  logic                i_cmpl_ready,
    output cmpl_t               o_cmpl,
    output logic                o_event_valid,
    output logic  [ CONN_W-1:0] o_event_conn,

    // Progress seen by the fence quiesce: plans whose steps are done, and record ends
    output logic       o_plan_done,
    output logic [2:0] o_finish_count,
    output logic       o_finish_pop
);

  localparam int STEP_W = BEATS_W;

  // FIFO STATUS
  logic [$clog2(DATA_BEATS+1)-1:0] beats_count;
  logic beats_empty;
  logic beats_full;
  logic [$clog2(8+1)-1:0] plans_count;
  logic plans_empty;
  logic plans_full;
  logic [$clog2(8+1)-1:0] aw_count;
  logic aw_empty;
  logic aw_full;
  logic [$clog2(4+1)-1:0] finish_count;
  logic finish_empty;
  logic finish_full;


  // BEAT AND PLAN QUEUES
  logic beat_ready;
  logic beat_valid;
  rxb_rd_beat_t beat;
  logic beat_pop;
  logic plan_valid;
  wplan_t plan_head;
  logic plan_pop;
  logic aw_fifo_valid;
  aw_t aw_head;
  logic aw_pop;

  ero_fifo_ram #(
      .WIDTH($bits(rxb_rd_beat_t)),
      .DEPTH(DATA_BEATS)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_beat_valid),
      .o_ready(beat_ready),
      .i_data (i_beat),
      .o_valid(beat_valid),
      .i_ready(beat_pop),
      .o_data (beat),
      .o_count(beats_count),
      .o_empty(beats_empty),
      .o_full (beats_full)
  );

  assign o_beat_pop = beat_pop;

  ero_fifo #(
      .WIDTH($bits(wplan_t)),
      .DEPTH(8)
  ) u_plans (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wplan_valid),
      .o_ready(o_wplan_ready),
      .i_data (i_wplan),
      .o_valid(plan_valid),
      .i_ready(plan_pop),
      .o_data (plan_head),
      .o_count(plans_count),
      .o_empty(plans_empty),
      .o_full (plans_full)
  );

  ero_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(8)
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_aw_valid),
      .o_ready(o_aw_ready),
      .i_data (i_aw),
      .o_valid(aw_fifo_valid),
      .i_ready(aw_pop),
      .o_data (aw_head),
      .o_count(aw_count),
      .o_empty(aw_empty),
      .o_full (aw_full)
  );

  // WRITE ADDRESS
  // W data of a burst starts only after its address has gone.
  logic aw_fire;
  logic [3:0] aw_ahead_r;
  logic w_start;

  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign aw_pop = aw_fifo_valid && (!o_axi_awvalid || i_axi_awready);
  assign o_axi_awsize = 3'd6;
  assign o_axi_awburst = 2'b01;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axi_awvalid <= 1'b0;
      aw_ahead_r <= '0;
    end else begin
      if (aw_pop) begin
        o_axi_awvalid <= 1'b1;
      end else if (i_axi_awready) begin
        o_axi_awvalid <= 1'b0;
      end
      aw_ahead_r <= aw_ahead_r + 4'(aw_fire) - 4'(w_start);
    end
    if (aw_pop) begin
      o_axi_awid   <= AXI_ID_W'(aw_head.id);
      o_axi_awaddr <= aw_head.addr;
      o_axi_awlen  <= aw_head.len;
    end
  end

  // WRITE DATA ENGINE
  typedef struct packed {
    logic         desc;
    logic         record_end;
    logic         digest_err;
    logic [127:0] descriptor;
    wplan_t       plan;
  } finish_t;

  logic act_r;
  wplan_t plan_r;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] steps_r;
  logic [STEP_W-1:0] w_beats_r;
  logic [STEP_W-1:0] read_beats_r;
  logic [LANE_W-1:0] end_lane_r;
  logic [STEP_W-1:0] trailer_beat_r;
  logic [LANE_W-1:0] trailer_lane_r;
  logic [BEAT_W-1:0] prev_r;
  logic digest_r;

  logic need_read;
  logic need_w;
  logic w_free;
  logic last_step;
  logic needs_finish;
  logic finish_ready;
  logic step_go;
  logic [BEAT_W-1:0] cur;
  logic [2*BEAT_W-1:0] joined;
  logic [BEAT_W-1:0] rotated;
  logic [BEAT_BYTES-1:0] strobe;
  logic capture_now;
  logic [LANE_W-1:0] digest_lane;
  logic digest_now;
  logic load_plan;
  logic [READ_LEN_W-1:0] plan_read_len;
  logic [LANE_W-1:0] plan_end;
  logic [STEP_W-1:0] plan_read_beats;
  logic [STEP_W-1:0] plan_w_beats;
  logic [STEP_W-1:0] plan_steps;

  assign need_read = step_r < read_beats_r;
  assign need_w = plan_r.kind == WP_WRITE && step_r < w_beats_r;
  assign w_free = !o_axi_wvalid || i_axi_wready;
  assign last_step = step_r == steps_r - 1'b1;
  assign needs_finish = plan_r.kind == WP_DESC || plan_r.record_end;
  assign step_go = act_r && (!need_read || beat_valid) && (!need_w || w_free) &&
      (!last_step || !needs_finish || finish_ready);
  assign beat_pop = step_go && need_read;

  assign cur = need_read ? beat.data : '0;
  assign joined = {cur, prev_r};
  assign rotated = joined[8*(BEAT_BYTES-int'(plan_r.lane))+:BEAT_W];

  always_comb begin
    strobe = '1;
    if (step_r == '0) begin
      strobe = ~low_mask(NBYTES_W'(plan_r.lane));
    end
    if (step_r == w_beats_r - 1'b1) begin
      strobe &= low_mask({1'b0, end_lane_r} + 7'd1);
    end
  end

  assign capture_now = need_read && (plan_r.kind == WP_TRAILER ||
      (plan_r.trailer_in && step_r == trailer_beat_r));
  assign digest_lane = (plan_r.kind == WP_TRAILER) ? '0 : trailer_lane_r;
  assign digest_now = capture_now ? cur[8*int'(digest_lane)+TS_DIGEST_ERR] : digest_r;

  // A new plan loads when the engine is idle or finishing, and a write waits for its address.
  assign load_plan = plan_valid && (!act_r || (step_go && last_step)) &&
      (plan_head.kind != WP_WRITE || aw_ahead_r != '0);
  assign plan_pop = load_plan;
  assign w_start = load_plan && plan_head.kind == WP_WRITE;
  assign plan_read_len = plan_head.bytes + (plan_head.trailer_in ? READ_LEN_W'(TRAILER_BYTES) : '0);
  assign plan_end = plan_head.lane + plan_head.bytes[LANE_W-1:0] - 1'b1;

  always_comb begin
    plan_w_beats = '0;
    case (plan_head.kind)
      WP_DESC: plan_read_beats = beats_of(READ_LEN_W'(REC_DATA_BYTES));
      WP_TRAILER: plan_read_beats = beats_of(READ_LEN_W'(TRAILER_BYTES));
      default: plan_read_beats = beats_of(plan_read_len);
    endcase
    if (plan_head.kind == WP_WRITE) begin
      plan_w_beats = beats_of(READ_LEN_W'(plan_head.lane) + plan_head.bytes);
    end
    plan_steps = (plan_w_beats > plan_read_beats) ? plan_w_beats : plan_read_beats;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
      o_axi_wvalid <= 1'b0;
    end else begin
      if (load_plan) begin
        act_r <= 1'b1;
      end else if (step_go && last_step) begin
        act_r <= 1'b0;
      end
      if (step_go && need_w) begin
        o_axi_wvalid <= 1'b1;
      end else if (i_axi_wready) begin
        o_axi_wvalid <= 1'b0;
      end
    end

    if (load_plan) begin
      plan_r <= plan_head;
      step_r <= '0;
      read_beats_r <= plan_read_beats;
      w_beats_r <= plan_w_beats;
      steps_r <= plan_steps;
      end_lane_r <= plan_end;
      trailer_beat_r <= STEP_W'(plan_head.bytes >> LANE_W);
      trailer_lane_r <= plan_head.bytes[LANE_W-1:0];
      prev_r <= '0;
      digest_r <= 1'b0;
    end else if (step_go) begin
      step_r <= step_r + 1'b1;
      if (need_read) begin
        prev_r <= beat.data;
      end
      digest_r <= digest_now;
    end

    if (step_go && need_w) begin
      o_axi_wdata <= rotated;
      o_axi_wstrb <= strobe;
      o_axi_wlast <= step_r == w_beats_r - 1'b1;
    end
  end

  // FINISH QUEUE
  logic finish_valid;
  finish_t finish;
  logic finish_pop;
  finish_t finish_in;

  always_comb begin
    finish_in.desc = plan_r.kind == WP_DESC;
    finish_in.record_end = plan_r.record_end;
    finish_in.digest_err = digest_now;
    finish_in.descriptor = cur[127:0];
    finish_in.plan = plan_r;
  end

  ero_fifo #(
      .WIDTH($bits(finish_t)),
      .DEPTH(4)
  ) u_finish (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(step_go && last_step && needs_finish),
      .o_ready(finish_ready),
      .i_data (finish_in),
      .o_valid(finish_valid),
      .i_ready(finish_pop),
      .o_data (finish),
      .o_count(finish_count),
      .o_empty(finish_empty),
      .o_full (finish_full)
  );

  // DESCRIPTOR AND RECORD END
  logic [7:0] desc_flags;
  logic [TAG_W-1:0] desc_cccid;
  logic [TAG_W-1:0] desc_ttag;
  logic [LEN_W-1:0] desc_datao;
  logic [LEN_W-1:0] desc_datal;
  logic desc_empty;
  dstate_t desc_state;
  logic [READ_LEN_W-1:0] desc_need;
  logic end_now;
  logic [COUNT_W-1:0] end_drained;
  logic want_fail;
  logic want_cmpl;
  logic finish_ports;
  logic finish_go;
  logic [READ_LEN_W-1:0] burst_min;

  assign desc_flags = finish.descriptor[8+:8];
  assign desc_cccid = finish.descriptor[16+:TAG_W];
  assign desc_ttag  = finish.descriptor[32+:TAG_W];
  assign desc_datao = finish.descriptor[64+:LEN_W];
  assign desc_datal = finish.descriptor[96+:LEN_W];
  assign desc_empty = desc_datal == '0;
  assign burst_min  = (i_glb.burst_min == '0) ? 13'd1 : i_glb.burst_min;

  always_comb begin
    desc_state = '0;
    desc_state.phase = desc_empty ? PHASE_DESC : PHASE_DATA;
    desc_state.tag = desc_flags[RF_C2H] ? desc_cccid : desc_ttag;
    desc_state.cccid = desc_cccid;
    desc_state.ttag = desc_ttag;
    desc_state.datao = desc_datao;
    desc_state.remain = desc_datal;
    desc_state.trailer = desc_flags[RF_TRAILER] && !desc_empty;
    desc_state.last_pdu = desc_flags[RF_LAST_PDU];
    desc_state.success = desc_flags[RF_SUCCESS];
    desc_state.c2h = desc_flags[RF_C2H];
    desc_state.drained = finish.plan.drained + COUNT_W'(desc_empty);
    desc_state.write_seq = finish.plan.write_seq;
  end

  assign desc_need = desc_empty ? READ_LEN_W'(REC_DATA_BYTES) :
      (desc_datal < LEN_W'(burst_min)) ? READ_LEN_W'(desc_datal) : burst_min;

  assign end_now = finish.record_end || (finish.desc && desc_empty);
  assign end_drained = finish.desc ? desc_state.drained : finish.plan.drained;
  assign want_fail = finish.record_end && finish.plan.tag_ok && finish.digest_err &&
      finish.plan.trailer_in;
  assign want_cmpl = finish.record_end && finish.plan.tag_ok && finish.plan.cmpl != CMPL_NONE;
  assign finish_ports = finish_valid && (!finish.desc || (i_dstate_wr_ready && i_need_ready)) &&
      (!want_fail || i_fail_ready) && (!end_now || i_drained_ready);
  assign finish_go = finish_ports && (!want_cmpl || i_cmpl_ready);
  assign finish_pop = finish_go;

  assign o_dstate_wr_valid = finish_go && finish.desc;
  assign o_dstate_wr_conn = finish.plan.conn[CONN_W-1:0];
  assign o_dstate_wr = desc_state;
  assign o_busy_clear_valid = finish_go && finish.desc;
  assign o_busy_clear_conn = finish.plan.conn[CONN_W-1:0];
  assign o_need_valid = finish_go && finish.desc;
  assign o_need = '{conn: finish.plan.conn, list: LIST_DATA, bytes: CREDIT_W'(desc_need)};

  assign o_fail_valid = finish_go && want_fail;
  assign o_fail_index = finish.plan.tag[INDEX_W-1:0];
  assign o_done_valid = finish_go && finish.record_end && finish.plan.tag_ok && finish.plan.done;
  assign o_done_index = finish.plan.tag[INDEX_W-1:0];
  assign o_drained_valid = finish_go && end_now;
  assign o_drained_conn = finish.plan.conn[CONN_W-1:0];
  assign o_drained = end_drained;
  assign o_event_valid = finish_go && end_now;
  assign o_event_conn = finish.plan.conn[CONN_W-1:0];

  always_comb begin
    o_cmpl = '0;
    o_cmpl.conn = finish.plan.conn;
    o_cmpl.kind = finish.plan.cmpl;
    o_cmpl.tag = finish.plan.tag;
    if (finish.plan.cmpl == CMPL_C2H) begin
      o_cmpl.data[0+:TAG_W] = finish.plan.cccid;
    end else begin
      o_cmpl.data[0+:TAG_W]  = finish.plan.ttag;
      o_cmpl.data[16+:TAG_W] = finish.plan.cccid;
      o_cmpl.data[32+:LEN_W] = finish.plan.length;
    end
  end
  assign o_cmpl_valid = finish_ports && want_cmpl;

  // FENCE PROGRESS
  assign o_plan_done = step_go && last_step;
  assign o_finish_count = finish_count;
  assign o_finish_pop = finish_pop;

  // UNUSED FIFO STATUS
  logic unused_fifo_status;
  logic unused_inputs;

  assign unused_inputs = ^{i_glb.quantum, i_glb.pool_cap, i_glb.hold_cap, i_glb.wr_cap, beat.nbytes,
                           beat.last, beat.list};

  assign unused_fifo_status = ^{beats_count, beats_empty, beats_full, plans_count, plans_empty,
                                plans_full, aw_count, aw_empty, aw_full, finish_empty,
                                finish_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> beat_ready);

  a_w_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ));

  a_aw_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awlen}
  ));

  a_digest_in_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_r && plan_r.trailer_in |-> int'(trailer_beat_r) < int'(read_beats_r));

  a_aw_before_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_start |-> aw_ahead_r != '0);
`endif

endmodule
