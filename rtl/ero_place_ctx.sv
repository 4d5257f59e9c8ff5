// Context table: banked check fields, cursor and extent words.
module ero_place_ctx
  import ero_pkg::*;
  import ero_place_pkg::*;
#(
    parameter int CONTEXTS = 4096,
    localparam int BANKS = 4,
    localparam int BANK_DEPTH = CONTEXTS / BANKS,
    localparam int BANK_ADDR_W = $clog2(BANK_DEPTH),
    localparam int INDEX_W = $clog2(CONTEXTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,

    // Init sweep
    input logic                   i_init_valid,
    input logic [BANK_ADDR_W-1:0] i_init_index,

    // Fence sweep: clears of one row, and the owner word writes of every bank for its copy
    input  logic    [      BANKS-1:0]                  i_sweep_clear,
    input  logic    [BANK_ADDR_W-1:0]                  i_sweep_row,
    output logic    [      BANKS-1:0]                  o_id_we,
    output logic    [      BANKS-1:0][BANK_ADDR_W-1:0] o_id_waddr,
    output ctx_id_t [      BANKS-1:0]                  o_id_wdata,

    // Setup from transmit intake
    input  logic       i_ctx_valid,
    output logic       o_ctx_ready,
    input  ctx_setup_t i_ctx,
    output logic       o_ctx_done,

    // Planner: cursor, extents and owner read, cursor and sequence write
    input  logic                   i_plan_rd_valid,
    input  logic     [INDEX_W-1:0] i_plan_rd_index,
    output cursor_t                o_plan_cursor,
    output extent_t  [        3:0] o_plan_extents,
    output ctx_id_t                o_plan_id,
    input  logic                   i_plan_wr_valid,
    input  logic     [INDEX_W-1:0] i_plan_wr_index,
    input  cursor_t                i_plan_cursor,
    input  logic                   i_seq_wr_valid,
    input  logic     [INDEX_W-1:0] i_seq_wr_index,
    input  ctx_seq_t               i_seq_wr,
    input  logic                   i_plan_fail_valid,
    output logic                   o_plan_fail_ready,
    input  logic     [INDEX_W-1:0] i_plan_fail_index,

    // Write engine: trailer status, command done, write response errors
    input  logic               i_wr_fail_valid,
    output logic               o_wr_fail_ready,
    input  logic [INDEX_W-1:0] i_wr_fail_index,
    input  logic               i_wr_done_valid,
    input  logic [INDEX_W-1:0] i_wr_done_index,
    input  logic               i_b_fail_valid,
    input  logic [INDEX_W-1:0] i_b_fail_index,

    // Extent fetch
    input  logic                  i_ext_wr_valid,
    output logic                  o_ext_wr_ready,
    input  logic    [INDEX_W-1:0] i_ext_wr_index,
    input  extent_t [        3:0] i_ext_wr,

    // Response capsule lookups: every bank reads the row of the first index in it, else of the
    // second
    input  logic                        i_look_re,
    input  logic     [1:0][INDEX_W-1:0] i_look_index,
    output ctx_id_t  [1:0]              o_look_id,
    output logic     [1:0]              o_look_failed,
    output logic     [1:0]              o_look_done,
    output ctx_seq_t [1:0]              o_look_seq,

    // Completion check and close
    input  logic                                i_eval_valid,
    input  logic     [INDEX_W-1:0]              i_eval_index,
    output ctx_id_t                             o_eval_id,
    output logic                                o_eval_failed,
    output logic                                o_eval_done,
    output ctx_seq_t                            o_eval_seq,
    // Closes of the capsule stage, never two in one bank
    input  logic     [        2:0]              i_close_valid,
    input  logic     [        2:0][INDEX_W-1:0] i_close_index
);

  typedef logic [1:0] bank_t;

  // The low index bits select the bank.
  typedef struct packed {
    logic [BANK_ADDR_W-1:0] row;
    bank_t                  bank;
  } split_t;

  split_t plan_rd_at;
  split_t eval_at;
  split_t id_wr_at;
  split_t [1:0] look_at;
  split_t fail_wr_at;
  split_t done_wr_at;
  split_t seq_wr_at;
  split_t [2:0] close_at;

  // WRITE ARBITRATION
  // Setup writes every field in one cycle, so it waits for a cycle in which no other writer and
  // no planner access needs any of the ports.
  logic setup_fire;
  logic any_close;
  logic fail_wr_valid;
  logic [INDEX_W-1:0] fail_wr_index;
  logic fail_wr;
  logic done_wr_valid;
  logic [INDEX_W-1:0] done_wr_index;
  logic done_wr;
  logic seq_wr_valid;
  logic [INDEX_W-1:0] seq_wr_index;
  ctx_seq_t seq_wr;
  logic setup_index_ok;
  logic [INDEX_W-1:0] setup_index;

  // A setup is taken into a register first, and its end offset is added there.
  logic setup_valid_r;
  ctx_setup_t setup_r;
  logic [OFFSET_W-1:0] setup_end_r;

  assign o_ctx_ready = i_run && !setup_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_valid_r <= 1'b0;
    end else if (i_ctx_valid && o_ctx_ready) begin
      setup_valid_r <= 1'b1;
    end else if (setup_fire) begin
      setup_valid_r <= 1'b0;
    end
    if (i_ctx_valid && o_ctx_ready) begin
      setup_r <= i_ctx;
      setup_end_r <= OFFSET_W'(i_ctx.base_off) + OFFSET_W'(i_ctx.length);
    end
  end

  assign setup_index = setup_r.index[INDEX_W-1:0];
  assign setup_index_ok = 32'(setup_r.index) < CONTEXTS;

  assign any_close = |i_close_valid;
  assign setup_fire = setup_valid_r && !i_init_valid && !any_close && !(|i_sweep_clear) &&
      !i_b_fail_valid &&
      !i_wr_fail_valid && !i_plan_fail_valid && !i_wr_done_valid && !i_seq_wr_valid &&
      !i_plan_rd_valid && !i_plan_wr_valid;

  always_comb begin
    fail_wr_valid = 1'b1;
    fail_wr = 1'b1;
    fail_wr_index = i_b_fail_index;
    if (i_b_fail_valid) begin
      fail_wr_index = i_b_fail_index;
    end else if (i_plan_fail_valid) begin
      fail_wr_index = i_plan_fail_index;
    end else if (i_wr_fail_valid) begin
      fail_wr_index = i_wr_fail_index;
    end else begin
      fail_wr_valid = setup_fire && setup_index_ok;
      fail_wr_index = setup_index;
      fail_wr = 1'b0;
    end
  end

  assign o_plan_fail_ready = !i_b_fail_valid;
  assign o_wr_fail_ready   = !i_b_fail_valid && !i_plan_fail_valid;

  always_comb begin
    done_wr_valid = i_wr_done_valid || (setup_fire && setup_index_ok);
    done_wr_index = i_wr_done_valid ? i_wr_done_index : setup_index;
    done_wr = i_wr_done_valid;
  end

  always_comb begin
    seq_wr_valid = i_seq_wr_valid || (setup_fire && setup_index_ok);
    seq_wr_index = i_seq_wr_valid ? i_seq_wr_index : setup_index;
    seq_wr = i_seq_wr_valid ? i_seq_wr : '0;
  end

  // SETUP ACKNOWLEDGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctx_done <= 1'b0;
    end else begin
      o_ctx_done <= setup_fire;
    end
  end

  // BANK AND ROW OF EACH ACCESS
  assign plan_rd_at = i_plan_rd_index;
  assign eval_at = i_eval_index;
  assign id_wr_at = setup_index;
  assign close_at = i_close_index;
  assign look_at = i_look_index;
  assign fail_wr_at = fail_wr_index;
  assign done_wr_at = done_wr_index;
  assign seq_wr_at = seq_wr_index;

  // CHECK FIELD BANKS
  // Three copies of the owner word give the planner, the capsule lookups and the completion
  // check their own read ports, so they never wait for each other.
  bank_t plan_bank_r;
  bank_t eval_bank_r;
  bank_t [1:0] look_bank_r;
  ctx_id_t [BANKS-1:0] plan_id_bank;
  ctx_id_t [BANKS-1:0] look_id_bank;
  ctx_id_t [BANKS-1:0] eval_id_bank;
  logic [BANKS-1:0] eval_fail_bank;
  logic [BANKS-1:0] eval_done_bank;
  ctx_seq_t [BANKS-1:0] eval_seq_bank;
  logic [BANKS-1:0] look_fail_bank;
  logic [BANKS-1:0] look_done_bank;
  ctx_seq_t [BANKS-1:0] look_seq_bank;

  always_ff @(posedge i_clk) begin
    if (i_plan_rd_valid) begin
      plan_bank_r <= plan_rd_at.bank;
    end
    if (i_eval_valid) begin
      eval_bank_r <= eval_at.bank;
    end
    if (i_look_re) begin
      look_bank_r <= {look_at[1].bank, look_at[0].bank};
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic id_we;
    logic [BANK_ADDR_W-1:0] id_waddr;
    ctx_id_t id_wdata;
    logic look_re;
    logic [BANK_ADDR_W-1:0] look_raddr;

    // A close clears the owner word, and a setup in a cycle without closes writes it. The fence
    // sweep goes first, and the capsule stage closes nothing in its banks meanwhile.
    always_comb begin
      id_we = i_init_valid || (setup_fire && setup_index_ok && id_wr_at.bank == bank);
      id_waddr = i_init_valid ? i_init_index : id_wr_at.row;
      id_wdata = i_init_valid ? '0 : ctx_id_t'{
          valid: 1'b1,
          owner: setup_r.conn,
          gen: setup_r.gen
      };
      for (int source = 2; source >= 0; source--) begin
        if (!i_init_valid && i_close_valid[source] && close_at[source].bank == bank) begin
          id_we = 1'b1;
          id_waddr = close_at[source].row;
          id_wdata = '0;
        end
      end
      if (i_sweep_clear[bank]) begin
        id_we = 1'b1;
        id_waddr = i_sweep_row;
        id_wdata = '0;
      end
    end

    assign o_id_we[bank] = id_we;
    assign o_id_waddr[bank] = id_waddr;
    assign o_id_wdata[bank] = id_wdata;

    assign look_re = i_look_re;
    assign look_raddr = (look_at[0].bank == bank) ? look_at[0].row : look_at[1].row;

    ero_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(ctx_id_t))
    ) u_plan_id (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (i_plan_rd_valid && plan_rd_at.bank == bank),
        .i_raddr(plan_rd_at.row),
        .o_rdata(plan_id_bank[bank]),
        .i_we   (id_we),
        .i_waddr(id_waddr),
        .i_wdata(id_wdata)
    );

    ero_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(ctx_id_t))
    ) u_look_id (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (look_re),
        .i_raddr(look_raddr),
        .o_rdata(look_id_bank[bank]),
        .i_we   (id_we),
        .i_waddr(id_waddr),
        .i_wdata(id_wdata)
    );

    ero_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(ctx_id_t))
    ) u_eval_id (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (i_eval_valid && eval_at.bank == bank),
        .i_raddr(eval_at.row),
        .o_rdata(eval_id_bank[bank]),
        .i_we   (id_we),
        .i_waddr(id_waddr),
        .i_wdata(id_wdata)
    );

    ero_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(1)
    ) u_look_fail (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (look_re),
        .i_raddr(look_raddr),
        .o_rdata(look_fail_bank[bank]),
        .i_we   (fail_wr_valid && fail_wr_at.bank == bank),
        .i_waddr(fail_wr_at.row),
        .i_wdata(fail_wr)
    );

    ero_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(1)
    ) u_look_done (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (look_re),
        .i_raddr(look_raddr),
        .o_rdata(look_done_bank[bank]),
        .i_we   (done_wr_valid && done_wr_at.bank == bank),
        .i_waddr(done_wr_at.row),
        .i_wdata(done_wr)
    );

    ero_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(ctx_seq_t))
    ) u_look_seq (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (look_re),
        .i_raddr(look_raddr),
        .o_rdata(look_seq_bank[bank]),
        .i_we   (seq_wr_valid && seq_wr_at.bank == bank),
        .i_waddr(seq_wr_at.row),
        .i_wdata(seq_wr)
    );

    ero_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(1)
    ) u_fail (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (i_eval_valid && eval_at.bank == bank),
        .i_raddr(eval_at.row),
        .o_rdata(eval_fail_bank[bank]),
        .i_we   (fail_wr_valid && fail_wr_at.bank == bank),
        .i_waddr(fail_wr_at.row),
        .i_wdata(fail_wr)
    );

    ero_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(1)
    ) u_done (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (i_eval_valid && eval_at.bank == bank),
        .i_raddr(eval_at.row),
        .o_rdata(eval_done_bank[bank]),
        .i_we   (done_wr_valid && done_wr_at.bank == bank),
        .i_waddr(done_wr_at.row),
        .i_wdata(done_wr)
    );

    ero_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(ctx_seq_t))
    ) u_seq (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (i_eval_valid && eval_at.bank == bank),
        .i_raddr(eval_at.row),
        .o_rdata(eval_seq_bank[bank]),
        .i_we   (seq_wr_valid && seq_wr_at.bank == bank),
        .i_waddr(seq_wr_at.row),
        .i_wdata(seq_wr)
    );
  end

  assign o_plan_id = plan_id_bank[plan_bank_r];
  assign o_look_id[0] = look_id_bank[look_bank_r[0]];
  assign o_look_id[1] = look_id_bank[look_bank_r[1]];

  for (genvar lookup = 0; lookup < 2; lookup++) begin : g_look
    assign o_look_failed[lookup] = look_fail_bank[look_bank_r[lookup]];
    assign o_look_done[lookup]   = look_done_bank[look_bank_r[lookup]];
    assign o_look_seq[lookup]    = look_seq_bank[look_bank_r[lookup]];
  end
  assign o_eval_id = eval_id_bank[eval_bank_r];
  assign o_eval_failed = eval_fail_bank[eval_bank_r];
  assign o_eval_done = eval_done_bank[eval_bank_r];
  assign o_eval_seq = eval_seq_bank[eval_bank_r];

  // CURSOR AND EXTENT WORDS
  logic cursor_en;
  logic cursor_we;
  logic [INDEX_W-1:0] cursor_addr;
  cursor_t cursor_wdata;
  cursor_t setup_cursor;
  logic extent_en;
  logic extent_we;
  logic [INDEX_W-1:0] extent_addr;
  extent_t [3:0] extent_wdata;
  logic ext_fire;

  always_comb begin
    setup_cursor = '0;
    setup_cursor.expect_off = OFFSET_W'(setup_r.base_off);
    setup_cursor.end_off = setup_end_r;
    setup_cursor.length = setup_r.length;
    setup_cursor.cccid = setup_r.cccid;
    setup_cursor.slots = (setup_r.inline_cnt > 3'd4) ? 3'd4 : setup_r.inline_cnt;
    setup_cursor.list_addr = setup_r.list_addr;
    setup_cursor.list_remain = setup_r.list_cnt;
  end

  assign cursor_en = i_plan_rd_valid || i_plan_wr_valid || (setup_fire && setup_index_ok);
  assign cursor_we = i_plan_wr_valid || (setup_fire && setup_index_ok);
  assign cursor_addr = i_plan_rd_valid ? i_plan_rd_index :
                       i_plan_wr_valid ? i_plan_wr_index : setup_index;
  assign cursor_wdata = i_plan_wr_valid ? i_plan_cursor : setup_cursor;

  assign ext_fire = i_ext_wr_valid && !i_plan_rd_valid && !setup_fire;
  assign o_ext_wr_ready = !i_plan_rd_valid && !setup_fire;

  assign extent_en = i_plan_rd_valid || ext_fire || (setup_fire && setup_index_ok);
  assign extent_we = ext_fire || (setup_fire && setup_index_ok);
  assign extent_addr = i_plan_rd_valid ? i_plan_rd_index : setup_fire ? setup_index :
                       i_ext_wr_index;
  assign extent_wdata = setup_fire ? setup_r.ext : i_ext_wr;

  ero_ram_sp #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(cursor_t))
  ) u_cursor (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (cursor_en),
      .i_we   (cursor_we),
      .i_addr (cursor_addr),
      .i_wdata(cursor_wdata),
      .o_rdata(o_plan_cursor)
  );

  ero_ram_sp #(
      .DEPTH(CONTEXTS),
      .WIDTH(4 * $bits(extent_t))
  ) u_extents (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (extent_en),
      .i_we   (extent_we),
      .i_addr (extent_addr),
      .i_wdata(extent_wdata),
      .o_rdata(o_plan_extents)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_planner_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_plan_rd_valid && i_plan_wr_valid));

  a_setup_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctx_valid && !o_ctx_ready |=> i_ctx_valid && $stable(
      i_ctx
  ));

  a_setup_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup_fire |-> setup_index_ok);

  a_fail_writers_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_fail_valid && o_wr_fail_ready |-> !i_b_fail_valid && !i_plan_fail_valid);

  a_no_close_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_valid |-> !any_close);

  logic [BANKS-1:0] close_banks;

  always_comb begin
    close_banks = '0;
    for (int source = 0; source < 3; source++) begin
      if (i_close_valid[source]) begin
        close_banks[close_at[source].bank] = 1'b1;
      end
    end
  end

  a_sweep_alone_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(i_sweep_clear & close_banks)));

  a_no_sweep_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_valid |-> !(|i_sweep_clear));

  a_closes_in_own_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_close_valid[0] && i_close_valid[1] |-> close_at[0].bank != close_at[1].bank) and
      (i_close_valid[0] && i_close_valid[2] |-> close_at[0].bank != close_at[2].bank) and
      (i_close_valid[1] && i_close_valid[2] |-> close_at[1].bank != close_at[2].bank));
`endif

endmodule
