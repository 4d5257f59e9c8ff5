// Input FIFO of the receive parser, with the read keys of each slice.
module ero_rx_parse_in
  import ero_pkg::*;
#(
    parameter int unsigned CONNS    = 1024,
    parameter int unsigned IN_DEPTH = 8,
    localparam int unsigned CONN_ADDR_W = $clog2(CONNS)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_slice_valid,
    input  slice_t                               i_slice,
    input  logic   [SLICE_CHECKS-1:0]            i_check_ok,
    output logic                                 o_slice_credit,
    input  logic                                 i_running,
    input  logic                                 i_ready,         // stage one takes a slice
    output logic                                 o_take,
    output logic   [ CONN_ADDR_W-1:0]            o_take_addr,
    output logic   [  SLICE_HDRS-1:0][TAG_W-1:0] o_take_cid,      // CID bytes of the headers
    output slice_t                               o_slice,
    output logic   [SLICE_CHECKS-1:0]            o_check_ok
);

  // Slices wait in a RAM, and only their connection IDs and the CID fields of their headers are
  // queued in flops, so the state RAMs and the hold table are read in the cycle a slice is taken.
  // Stage one works on the RAM's read data, which holds until the next slice is taken. A slice
  // that finds the queue empty and stage one free is taken in its arrival cycle through a register
  // beside the RAM, which saves the queue's cycle.
  localparam int unsigned IN_ADDR_W = $clog2(IN_DEPTH);
  localparam logic [IN_ADDR_W-1:0] IN_LAST = IN_ADDR_W'(IN_DEPTH - 1);

  typedef struct packed {
    slice_t                  slice;
    logic [SLICE_CHECKS-1:0] check_ok;
  } in_word_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0]             conn;
    logic [SLICE_HDRS-1:0][TAG_W-1:0] cid;
  } in_key_t;

  logic load;
  logic direct;  // the arriving slice is taken at once
  logic direct_r;
  logic take;
  in_word_t in_word;
  in_word_t ram_word;
  in_word_t direct_word_r;
  in_word_t out_word;
  in_key_t in_key;
  in_key_t queue_key;
  logic queue_ready;
  logic queue_valid;
  logic [$clog2(IN_DEPTH+1)-1:0] queue_count;
  logic queue_empty;
  logic queue_full;
  logic unused_queue_status;
  logic [IN_ADDR_W-1:0] write_slot_r;
  logic [IN_ADDR_W-1:0] read_slot_r;

  // CID FIELDS
  // Completed headers in byte order, and the bytes where a response capsule keeps its CID
  logic [SLICE_HDRS-1:0] slot_hdr;

  always_comb begin
    logic slot;
    slot = 1'b0;
    slot_hdr = '0;
    slot_hdr[1] = 1'b1;
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      if (i_slice.side.piece[p].valid && i_slice.side.piece[p].hdr_done) begin
        slot_hdr[slot] = i_slice.side.piece[p].hdr_idx;
        slot = 1'b1;
      end
    end
  end

  assign in_word.slice = i_slice;
  assign in_word.check_ok = i_check_ok;
  assign in_key.conn = i_slice.conn;

  always_comb begin
    for (int unsigned h = 0; h < SLICE_HDRS; h++) begin
      in_key.cid[h] = i_slice.side.hdr[slot_hdr[h]].bytes[8*(HLEN_CH+12)+:TAG_W];
    end
  end

  // QUEUE
  assign unused_queue_status = ^{queue_count, queue_empty, queue_full};
  assign load = queue_valid && i_ready && i_running;
  assign direct = i_slice_valid && !queue_valid && i_ready && i_running;
  assign take = load || direct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_r <= '0;
      read_slot_r  <= '0;
    end else begin
      if (i_slice_valid && !direct) begin
        write_slot_r <= write_slot_r == IN_LAST ? '0 : write_slot_r + 1'b1;
      end
      if (load) begin
        read_slot_r <= read_slot_r == IN_LAST ? '0 : read_slot_r + 1'b1;
      end
    end
  end

  ero_ram_1r1w #(
      .DEPTH(IN_DEPTH),
      .WIDTH($bits(in_word_t))
  ) u_in_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (load),
      .i_raddr(read_slot_r),
      .o_rdata(ram_word),
      .i_we   (i_slice_valid && !direct),
      .i_waddr(write_slot_r),
      .i_wdata(in_word)
  );

  ero_fifo #(
      .WIDTH($bits(in_key_t)),
      .DEPTH(IN_DEPTH)
  ) u_in_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_slice_valid && !direct),
      .o_ready(queue_ready),
      .i_data (in_key),
      .o_valid(queue_valid),
      .i_ready(load),
      .o_data (queue_key),
      .o_count(queue_count),
      .o_empty(queue_empty),
      .o_full (queue_full)
  );

  // DIRECT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      direct_r <= 1'b0;
    end else if (take) begin
      direct_r <= direct;
    end
  end

  always_ff @(posedge i_clk) begin
    if (direct) begin
      direct_word_r <= in_word;
    end
  end

  assign out_word = direct_r ? direct_word_r : ram_word;
  assign o_slice = out_word.slice;
  assign o_check_ok = out_word.check_ok;
  assign o_take = take;
  assign o_take_addr = queue_valid ? queue_key.conn[CONN_ADDR_W-1:0] : i_slice.conn[CONN_ADDR_W-1:0];
  assign o_take_cid = queue_valid ? queue_key.cid : in_key.cid;

  // CREDIT
  logic credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= 1'b0;
    end else begin
      credit_r <= take;
    end
  end

  assign o_slice_credit = credit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  int unsigned slices_held;
  logic taken_r;
  logic [CONN_ID_W-1:0] taken_conn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slices_held <= 0;
    end else begin
      slices_held <= slices_held + 32'(i_slice_valid) - 32'(credit_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
    end else if (take) begin
      taken_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      taken_conn_r <= queue_valid ? queue_key.conn : i_slice.conn;
    end
  end

  a_credit_respected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slice_valid |-> queue_ready);

  a_slices_within_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slices_held <= IN_DEPTH);

  a_slice_conn_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slice_valid |->
      32'(i_slice.conn) < CONNS);

  a_no_take_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_running);

  a_queue_matches_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r |->
      out_word.slice.conn == taken_conn_r);
`endif

endmodule
