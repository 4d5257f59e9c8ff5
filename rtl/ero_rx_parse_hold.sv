// Per-context table of the last data record that named a context, for the hold of response capsules.
module ero_rx_parse_hold
  import ero_pkg::*;
  import ero_rx_parse_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookups, issued as a slice enters stage one
    input logic                             i_look_valid,
    input logic [SLICE_HDRS-1:0][TAG_W-1:0] i_look_tag,

    // The slice in stage one
    input logic i_valid,
    input logic i_advance,
    input logic [CONN_ID_W-1:0] i_conn,
    input logic [RXP_COUNT_W-1:0] i_records,  // data records ended before the slice
    input logic [SLICE_HDRS-1:0] i_taken,  // header accepted, no fault
    input logic [SLICE_HDRS-1:0] i_c2h,  // C2HData header
    input logic [SLICE_HDRS-1:0] i_resp,  // CapsuleResp header
    input logic [SLICE_HDRS-1:0][TAG_W-1:0] i_tag,
    input logic [SLICE_HDRS-1:0][1:0] i_ends,  // data records ended in the slice before
    input logic i_first_ends,  // the same for the first header, early
    output logic o_busy,  // a second write is still due
    output logic [SLICE_HDRS-1:0] o_hold,
    output logic [SLICE_HDRS-1:0][RXP_COUNT_W-1:0] o_stamp,

    output logic o_init_done
);

  localparam int unsigned INDEX_W = $clog2(CONTEXTS);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CONTEXTS - 1);

  typedef struct packed {
    logic                   valid;
    logic [CONN_ID_W-1:0]   conn;
    logic [GEN_W-1:0]       gen;
    logic [RXP_COUNT_W-1:0] count;  // number of the data record since the enable
  } entry_t;

  // A write as stage one leaves it: the number is summed one cycle later
  typedef struct packed {
    logic                   valid;
    logic [INDEX_W-1:0]     index;
    logic [CONN_ID_W-1:0]   conn;
    logic [GEN_W-1:0]       gen;
    logic [RXP_COUNT_W-1:0] records;
    logic [1:0]             ends;
  } write_t;

  function automatic entry_t entry_of(input logic [CONN_ID_W-1:0] conn, input logic [GEN_W-1:0] gen,
                                      input logic [RXP_COUNT_W-1:0] records,
                                      input logic [1:0] ends);
    return '{valid: 1'b1, conn: conn, gen: gen, count: records + RXP_COUNT_W'(ends) + 1'b1};
  endfunction

  // INIT SWEEP
  logic [INDEX_W-1:0] sweep_r;
  logic init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
      init_done_r <= 1'b0;
    end else if (!init_done_r) begin
      sweep_r <= sweep_r + 1'b1;
      init_done_r <= sweep_r == LAST_INDEX;
    end
  end

  assign o_init_done = init_done_r;

  // WRITES
  // A data header writes its context's entry with its own record number. A slice with two such
  // headers writes the first one in an extra cycle, while it waits in stage one. The write is
  // registered and reaches the RAM one cycle later, because its fields end the piece walk.
  logic [SLICE_HDRS-1:0] want;
  logic first_done_r;
  logic slot;
  write_t write;
  write_t write_r;

  always_comb begin
    for (int unsigned h = 0; h < SLICE_HDRS; h++) begin
      want[h] = i_valid && i_taken[h] && i_c2h[h];
    end
  end

  assign o_busy = want[0] && want[1] && !first_done_r;
  assign slot   = want[1] && !o_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_done_r <= 1'b0;
    end else begin
      first_done_r <= (o_busy || first_done_r) && !i_advance;
    end
  end

  always_comb begin
    write.valid = (want[0] || want[1]) && (o_busy || i_advance);
    write.index = i_tag[slot][INDEX_W-1:0];
    write.conn = i_conn;
    write.gen = i_tag[slot][TAG_W-1-:GEN_W];
    write.records = i_records;
    write.ends = i_ends[slot];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r.valid <= 1'b0;
    end else begin
      write_r.valid <= write.valid;
    end
    write_r.index <= write.index;
    write_r.conn <= write.conn;
    write_r.gen <= write.gen;
    write_r.records <= write.records;
    write_r.ends <= write.ends;
  end

  logic ram_we;
  logic [INDEX_W-1:0] ram_waddr;
  entry_t ram_wdata;

  always_comb begin
    ram_we = write_r.valid;
    ram_waddr = write_r.index;
    ram_wdata = entry_of(write_r.conn, write_r.gen, write_r.records, write_r.ends);
    if (!init_done_r) begin
      ram_we = 1'b1;
      ram_waddr = sweep_r;
      ram_wdata = '0;
    end
  end

  // LOOKUPS
  // Two copies serve the two headers of a slice. A read misses the write that reaches the RAM in
  // its own cycle and the one that leaves stage one then, so both are kept beside it, the newer
  // winning. A data header ahead in the same slice wins over all.
  entry_t [SLICE_HDRS-1:0] read_entry;
  write_t missed_old_r;
  write_t missed_new_r;

  for (genvar h = 0; h < SLICE_HDRS; h++) begin : g_copy
    ero_ram_1r1w #(
        .DEPTH(CONTEXTS),
        .WIDTH($bits(entry_t))
    ) u_table (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (i_look_valid),
        .i_raddr(i_look_tag[h][INDEX_W-1:0]),
        .o_rdata(read_entry[h]),
        .i_we   (ram_we),
        .i_waddr(ram_waddr),
        .i_wdata(ram_wdata)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      missed_old_r.valid <= 1'b0;
      missed_new_r.valid <= 1'b0;
    end else if (i_look_valid) begin
      missed_old_r.valid <= write_r.valid;
      missed_new_r.valid <= write.valid;
    end
    if (i_look_valid) begin
      missed_old_r.index <= write_r.index;
      missed_old_r.conn <= write_r.conn;
      missed_old_r.gen <= write_r.gen;
      missed_old_r.records <= write_r.records;
      missed_old_r.ends <= write_r.ends;
      missed_new_r.index <= write.index;
      missed_new_r.conn <= write.conn;
      missed_new_r.gen <= write.gen;
      missed_new_r.records <= write.records;
      missed_new_r.ends <= write.ends;
    end
  end

  // STAMPS
  // An entry numbered beyond the records that can have ended before the header is left from
  // before an enable and gives no hold.
  entry_t [ SLICE_HDRS-1:0] current;
  logic   [RXP_COUNT_W-1:0] limit;

  assign limit = i_records + RXP_COUNT_W'(2);

  always_comb begin
    for (int unsigned h = 0; h < SLICE_HDRS; h++) begin
      logic [RXP_COUNT_W-1:0] age;
      current[h] = read_entry[h];
      if (missed_old_r.valid && missed_old_r.index == i_tag[h][INDEX_W-1:0]) begin
        current[h] =
            entry_of(missed_old_r.conn, missed_old_r.gen, missed_old_r.records, missed_old_r.ends);
      end
      if (missed_new_r.valid && missed_new_r.index == i_tag[h][INDEX_W-1:0]) begin
        current[h] =
            entry_of(missed_new_r.conn, missed_new_r.gen, missed_new_r.records, missed_new_r.ends);
      end
      if (h == 1 && i_taken[0] && i_c2h[0] && i_tag[0][INDEX_W-1:0] == i_tag[1][INDEX_W-1:0]) begin
        current[h] = '{
            valid: 1'b1,
            conn: i_conn,
            gen: i_tag[0][TAG_W-1-:GEN_W],
            count: i_records + RXP_COUNT_W'(i_first_ends) + 1'b1
        };
      end
      age = limit - current[h].count;
      o_hold[h] = i_resp[h] && current[h].valid && current[h].conn == i_conn &&
          current[h].gen == i_tag[h][TAG_W-1-:GEN_W] && !age[RXP_COUNT_W-1];
      o_stamp[h] = o_hold[h] ? current[h].count : '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The sweep clears every entry once, so it takes exactly CONTEXTS cycles after reset.
  int unsigned sweep_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_cycles <= 0;
    end else if (!init_done_r) begin
      sweep_cycles <= sweep_cycles + 1;
    end
  end

  a_sweep_covers_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      init_done_r
  ) |-> sweep_cycles == CONTEXTS);

  a_no_lookup_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look_valid |-> init_done_r);

  a_busy_only_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> i_valid && !i_advance);

  a_two_writes_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |=> i_valid && !o_busy);

  a_first_ends_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_taken[0] && i_c2h[0] |-> 2'(i_first_ends) == i_ends[0]);

  a_context_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write.valid |-> 32'(write.index) < CONTEXTS);
`endif

endmodule
