// Transmit payload reads: read tags, landing cells and the banked landing buffer.
module ero_tx_build_read
  import ero_pkg::*;
#(
    parameter int JOBS = 64,
    parameter int JOB_CELLS = 64,
    parameter int CELLS = 1024,  // landing cells of 64 bytes
    parameter int BANKS = 4,
    localparam int JOB_W = $clog2(JOBS),
    localparam int CELL_W = $clog2(JOB_CELLS),
    localparam int CELL_COUNT_W = $clog2(JOB_CELLS + 1),
    localparam int CELL_ID_W = $clog2(CELLS),
    localparam int LIST_W = JOB_W + CELL_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Reads planned
    input  logic                    i_rd_valid,
    output logic                    o_rd_ready,
    input  logic [       JOB_W-1:0] i_rd_slot,
    input  logic [      CELL_W-1:0] i_rd_base,
    input  logic [CELL_COUNT_W-1:0] i_rd_cells,
    input  logic [      ADDR_W-1:0] i_rd_addr,
    input  logic [   CONN_ID_W-1:0] i_rd_conn,

    // AXI read channels
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [  ADDR_W-1:0] o_axi_araddr,
    output logic [         7:0] o_axi_arlen,
    input  logic                i_axi_rvalid,
    output logic                o_axi_rready,
    input  logic [AXI_ID_W-1:0] i_axi_rid,
    input  logic [  BEAT_W-1:0] i_axi_rdata,
    input  logic [         1:0] i_axi_rresp,
    input  logic                i_axi_rlast,

    // A read has landed whole
    output logic             o_landed,
    output logic [JOB_W-1:0] o_landed_slot,
    output logic             o_landed_error, // a beat of the read had an error response

    // Emitter side
    input  logic                 i_list_re,
    input  logic [   LIST_W-1:0] i_list_addr,
    output logic [CELL_ID_W-1:0] o_list_cell,
    input  logic                 i_land_re,
    input  logic [CELL_ID_W-1:0] i_land_cell,
    output logic [   BEAT_W-1:0] o_land_data,
    input  logic                 i_cell_free,
    input  logic [CELL_ID_W-1:0] i_cell_free_id,

    output logic o_err_valid,
    output err_t o_err,

    output logic o_init_done
);

  localparam int TAGS = TXB_TAGS;
  localparam int READ_TAG_W = $clog2(TAGS);
  localparam int TAG_SLOTS = 1 << READ_TAG_W;  // a tag indexes whole arrays, the top slots stay idle
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROWS = CELLS / BANKS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int SWEEP_W = $clog2(CELLS + 1);
  localparam int REQUEST_DEPTH = 4;

  typedef struct packed {
    logic [JOB_W-1:0]        slot;
    logic [CELL_W-1:0]       base;
    logic [CELL_COUNT_W-1:0] cells;
    logic [ADDR_W-1:0]       addr;
    logic [CONN_ID_W-1:0]    conn;
  } read_req_t;

  // INIT SWEEP
  // Every landing cell enters the free FIFO once.
  logic init_r;
  logic [SWEEP_W-1:0] sweep_r;
  logic free_push_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r  <= 1'b1;
      sweep_r <= '0;
    end else if (init_r && free_push_ready) begin
      sweep_r <= sweep_r + 1'b1;
      init_r  <= sweep_r != SWEEP_W'(CELLS - 1);
    end
  end

  assign o_init_done = !init_r;

  // FREE CELLS
  logic cell_valid;
  logic cell_take;
  logic [CELL_ID_W-1:0] cell_id;

  ero_fifo_ram #(
      .WIDTH(CELL_ID_W),
      .DEPTH(CELLS)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(init_r || i_cell_free),
      .o_ready(free_push_ready),
      .i_data (init_r ? CELL_ID_W'(sweep_r) : i_cell_free_id),
      .o_valid(cell_valid),
      .i_ready(cell_take),
      .o_data (cell_id),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // REQUESTS
  logic req_valid;
  logic req_pop;
  read_req_t req;

  ero_fifo #(
      .WIDTH($bits(read_req_t)),
      .DEPTH(REQUEST_DEPTH)
  ) u_requests (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rd_valid),
      .o_ready(o_rd_ready),
      .i_data ({i_rd_slot, i_rd_base, i_rd_cells, i_rd_addr, i_rd_conn}),
      .o_valid(req_valid),
      .i_ready(req_pop),
      .o_data (req),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // TAGS
  logic [TAG_SLOTS-1:0] busy_r;
  logic tag_free;
  logic [READ_TAG_W-1:0] free_tag;
  logic [JOB_W-1:0] tag_slot_r[TAG_SLOTS];
  logic [CELL_W-1:0] tag_base_r[TAG_SLOTS];
  logic [CELL_W-1:0] tag_beat_r[TAG_SLOTS];
  logic [CONN_ID_W-1:0] tag_conn_r[TAG_SLOTS];
  logic [CELL_COUNT_W-1:0] tag_cells_r[TAG_SLOTS];
  logic [CELL_W-1:0] tag_written_r[TAG_SLOTS];
  logic [TAG_SLOTS-1:0] tag_err_r;

  always_comb begin
    tag_free = 1'b0;
    free_tag = '0;
    for (int tag = TAGS - 1; tag >= 0; tag--) begin
      if (!busy_r[tag]) begin
        tag_free = 1'b1;
        free_tag = READ_TAG_W'(tag);
      end
    end
  end

  // CELL ALLOCATION
  // A read takes its tag first and one cell a cycle, and its address goes out with its last cell,
  // so no beat can return before its cell is known. The next read starts in the same cycle.
  logic alloc_active_r;
  read_req_t alloc_r;
  logic [READ_TAG_W-1:0] alloc_tag_r;
  logic [CELL_COUNT_W-1:0] alloc_index_r;
  logic alloc_final;
  logic last_take;
  logic alloc_start;
  logic ar_valid_r;
  logic ar_free;

  assign ar_free = !ar_valid_r || i_axi_arready;
  assign alloc_final = alloc_index_r + 1'b1 == alloc_r.cells;
  assign cell_take = alloc_active_r && cell_valid && (!alloc_final || ar_free);
  assign last_take = cell_take && alloc_final;
  assign alloc_start = (!alloc_active_r || last_take) && req_valid && tag_free && !init_r;
  assign req_pop = alloc_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_active_r <= 1'b0;
      alloc_index_r <= '0;
      ar_valid_r <= 1'b0;
    end else begin
      if (alloc_start) begin
        alloc_active_r <= 1'b1;
        alloc_index_r  <= '0;
      end else if (last_take) begin
        alloc_active_r <= 1'b0;
      end else if (cell_take) begin
        alloc_index_r <= alloc_index_r + 1'b1;
      end
      if (last_take) begin
        ar_valid_r <= 1'b1;
      end else if (i_axi_arready) begin
        ar_valid_r <= 1'b0;
      end
    end
    if (alloc_start) begin
      alloc_r <= req;
      alloc_tag_r <= free_tag;
    end
    if (last_take) begin
      o_axi_arid   <= AXI_ID_W'(TXB_TAG_BASE + 32'(alloc_tag_r));
      o_axi_araddr <= alloc_r.addr;
      o_axi_arlen  <= 8'(alloc_r.cells - 1'b1);
    end
  end

  assign o_axi_arvalid = ar_valid_r;

  // CELL LISTS
  // One copy for the landing of read data and one for the emitter.
  logic [LIST_W-1:0] list_waddr;
  logic [LIST_W-1:0] land_list_addr;
  logic land_list_re;
  logic [CELL_ID_W-1:0] land_list_cell;

  assign list_waddr = {alloc_r.slot, alloc_r.base + CELL_W'(alloc_index_r)};

  ero_ram_1r1w #(
      .DEPTH(JOBS * JOB_CELLS),
      .WIDTH(CELL_ID_W)
  ) u_list_land (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (land_list_re),
      .i_raddr(land_list_addr),
      .o_rdata(land_list_cell),
      .i_we   (cell_take),
      .i_waddr(list_waddr),
      .i_wdata(cell_id)
  );

  ero_ram_1r1w #(
      .DEPTH(JOBS * JOB_CELLS),
      .WIDTH(CELL_ID_W)
  ) u_list_emit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_list_re),
      .i_raddr(i_list_addr),
      .o_rdata(o_list_cell),
      .i_we   (cell_take),
      .i_waddr(list_waddr),
      .i_wdata(cell_id)
  );

  // READ DATA
  // A beat is taken and its cell looked up. It is then written to its bank unless the emitter reads
  // that bank in the same cycle, in which case it moves to a hold register. The hold register
  // writes first, and RREADY is low only while both wait.
  logic r_take;
  logic [READ_TAG_W-1:0] r_tag;
  logic w_valid_r;
  logic [READ_TAG_W-1:0] w_tag_r;
  logic [BEAT_W-1:0] w_data_r;
  logic w_error_r;
  logic h_valid_r;
  logic [READ_TAG_W-1:0] h_tag_r;
  logic [BEAT_W-1:0] h_data_r;
  logic h_error_r;
  logic [CELL_ID_W-1:0] h_cell_r;
  logic [BANK_W-1:0] read_bank;
  logic h_go;
  logic w_go;
  logic w_to_hold;
  logic write;
  logic [READ_TAG_W-1:0] write_tag;
  logic [CELL_ID_W-1:0] write_cell;
  logic [BEAT_W-1:0] write_data;
  logic write_error;
  logic write_last;

  assign r_tag = i_axi_rid - AXI_ID_W'(TXB_TAG_BASE);
  assign read_bank = BANK_W'(i_land_cell);
  assign h_go = h_valid_r && !(i_land_re && read_bank == BANK_W'(h_cell_r));
  assign w_go = w_valid_r && !h_go && !(i_land_re && read_bank == BANK_W'(land_list_cell));
  assign w_to_hold = w_valid_r && !w_go && (!h_valid_r || h_go);
  assign o_axi_rready = !init_r && (!w_valid_r || w_go || w_to_hold);
  assign r_take = i_axi_rvalid && o_axi_rready;
  assign land_list_re = r_take;
  assign land_list_addr = {tag_slot_r[r_tag], tag_base_r[r_tag] + tag_beat_r[r_tag]};

  assign write = h_go || w_go;
  assign write_tag = h_go ? h_tag_r : w_tag_r;
  assign write_cell = h_go ? h_cell_r : land_list_cell;
  assign write_data = h_go ? h_data_r : w_data_r;
  assign write_error = h_go ? h_error_r : w_error_r;
  assign write_last = CELL_COUNT_W'(tag_written_r[write_tag]) + 1'b1 == tag_cells_r[write_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      h_valid_r <= 1'b0;
    end else begin
      if (r_take) begin
        w_valid_r <= 1'b1;
      end else if (w_go || w_to_hold) begin
        w_valid_r <= 1'b0;
      end
      if (w_to_hold) begin
        h_valid_r <= 1'b1;
      end else if (h_go) begin
        h_valid_r <= 1'b0;
      end
    end
    if (r_take) begin
      w_tag_r   <= r_tag;
      w_data_r  <= i_axi_rdata;
      w_error_r <= i_axi_rresp[1];
    end
    if (w_to_hold) begin
      h_tag_r   <= w_tag_r;
      h_data_r  <= w_data_r;
      h_error_r <= w_error_r;
      h_cell_r  <= land_list_cell;
    end
  end

  // Tag table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      tag_err_r <= '0;
    end else begin
      if (alloc_start) begin
        busy_r[free_tag] <= 1'b1;
        tag_err_r[free_tag] <= 1'b0;
      end
      if (write && write_error) begin
        tag_err_r[write_tag] <= 1'b1;
      end
      if (write && write_last) begin
        busy_r[write_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_start) begin
      tag_slot_r[free_tag] <= req.slot;
      tag_base_r[free_tag] <= req.base;
      tag_beat_r[free_tag] <= '0;
      tag_written_r[free_tag] <= '0;
      tag_conn_r[free_tag] <= req.conn;
      tag_cells_r[free_tag] <= req.cells;
    end
    if (r_take) begin
      tag_beat_r[r_tag] <= tag_beat_r[r_tag] + 1'b1;
    end
    if (write) begin
      tag_written_r[write_tag] <= tag_written_r[write_tag] + 1'b1;
    end
  end

  assign o_landed = write && write_last;
  assign o_landed_slot = tag_slot_r[write_tag];
  assign o_landed_error = write_error || tag_err_r[write_tag];

  // An error response is logged once per read as a fatal error, which opens the connection's
  // fence. Its data is landed, and its job is held until the fence drops it without sending.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= write && write_last && (write_error || tag_err_r[write_tag]);
    end
    o_err.conn  <= tag_conn_r[write_tag];
    o_err.code  <= ERR_AXI_READ;
    o_err.fatal <= 1'b1;
    o_err.tag   <= '0;
  end

  // LANDING BANKS
  logic [BEAT_W-1:0] bank_rdata  [BANKS];
  logic [BANK_W-1:0] read_bank_r;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = i_land_re && read_bank == BANK_W'(bank);
    assign bank_write = write && BANK_W'(write_cell) == BANK_W'(bank);

    ero_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(BEAT_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bank_read || bank_write),
        .i_we   (bank_write),
        .i_addr (bank_read ? ROW_W'(i_land_cell >> BANK_W) : ROW_W'(write_cell >> BANK_W)),
        .i_wdata(write_data),
        .o_rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_land_re) begin
      read_bank_r <= read_bank;
    end
  end

  assign o_land_data = bank_rdata[read_bank_r];

  logic unused_read;
  assign unused_read = ^{i_axi_rresp[0], alloc_r.conn};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CELLS % BANKS == 0 && CELLS >= 2 * JOB_CELLS)
    else $fatal(1, "ero_tx_build_read: CELLS %0d not supported", CELLS);
  end

  a_r_tag_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> i_axi_rid >= AXI_ID_W'(TXB_TAG_BASE) && busy_r[r_tag]);

  a_r_in_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_take |-> i_axi_rlast == (CELL_COUNT_W'(tag_beat_r[r_tag]) + 1'b1 ==
      tag_cells_r[r_tag]));

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen}
  ));

  a_ar_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> {3'd0, o_axi_araddr[11:6]} + {1'b0, o_axi_arlen} < 9'd64);

  a_cell_list_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_start |-> int'(req.base) + int'(req.cells) <= JOB_CELLS && req.cells != '0);

  a_free_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_free |-> free_push_ready);

  a_no_read_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r |-> !o_axi_arvalid);
`endif

endmodule
