// Short event queue whose tail absorbs a new event of the same key.
module ero_rx_buf_merge_fifo #(
    parameter  int KEY_W   = 10,
    parameter  int FIELDS  = 1,
    parameter  int FIELD_W = 16,
    parameter  int FLAGS   = 1,
    parameter  int LAST_W  = 1,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic [         KEY_W-1:0] i_key,
    input  logic [FIELDS*FIELD_W-1:0] i_fields,
    input  logic [         FLAGS-1:0] i_flags,
    input  logic [        LAST_W-1:0] i_last,       // the newest event's value wins a merge
    output logic                      o_room,       // two more events fit
    output logic                      o_valid,
    input  logic                      i_ready,
    output logic [         KEY_W-1:0] o_key,
    output logic [FIELDS*FIELD_W-1:0] o_fields,
    output logic [         FLAGS-1:0] o_flags,
    output logic [        LAST_W-1:0] o_last,
    output logic [       COUNT_W-1:0] o_count,
    input  logic [         KEY_W-1:0] i_probe_key,
    output logic                      o_probe_hit   // an entry of this key carries a flag
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam int INDEX_W = $clog2(DEPTH);
  localparam logic [INDEX_W-1:0] LAST = INDEX_W'(DEPTH - 1);

  logic [KEY_W-1:0] key_r[DEPTH];
  logic [FIELDS*FIELD_W-1:0] fields_r[DEPTH];
  logic [FLAGS-1:0] flags_r[DEPTH];
  logic [LAST_W-1:0] last_r[DEPTH];
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [INDEX_W-1:0] head_r;
  logic [INDEX_W-1:0] tail_r;  // next free slot
  logic [INDEX_W-1:0] last_slot;  // newest entry
  logic room_r;
  logic push;
  logic pop;
  logic merge;
  logic headroom;
  logic [FIELDS*FIELD_W-1:0] merged_fields;

  function automatic logic [INDEX_W-1:0] next_slot(input logic [INDEX_W-1:0] slot);
    return (slot == LAST) ? '0 : slot + 1'b1;
  endfunction

  assign pop = i_ready && count_r != '0;
  assign last_slot = (tail_r == '0) ? LAST : tail_r - 1'b1;

  // MERGE
  // An event joins the newest entry only when that entry is not the head, so a pop in the same
  // cycle never takes an entry that is being changed. Fields add up, and the last value is
  // the newest. Flags end an entry, and a field near its top ends it too.
  always_comb begin
    headroom = 1'b1;
    merged_fields = '0;
    for (int field = 0; field < FIELDS; field++) begin
      if (fields_r[last_slot][field*FIELD_W+FIELD_W-1]) begin
        headroom = 1'b0;
      end
      merged_fields[field*FIELD_W+:FIELD_W] = fields_r[last_slot][field*FIELD_W+:FIELD_W] +
          i_fields[field*FIELD_W+:FIELD_W];
    end
  end

  assign merge = i_valid && count_r >= COUNT_W'(2) && key_r[last_slot] == i_key &&
      flags_r[last_slot] == '0 && headroom;
  assign push = i_valid && !merge;

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (merge) begin
      fields_r[last_slot] <= merged_fields;
      flags_r[last_slot]  <= i_flags;
      last_r[last_slot]   <= i_last;
    end
    if (push) begin
      key_r[tail_r] <= i_key;
      fields_r[tail_r] <= i_fields;
      flags_r[tail_r] <= i_flags;
      last_r[tail_r] <= i_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      room_r  <= 1'b0;
    end else begin
      count_r <= count_nxt;
      room_r  <= count_nxt <= FULL - COUNT_W'(2);
      if (push) begin
        tail_r <= next_slot(tail_r);
      end
      if (pop) begin
        head_r <= next_slot(head_r);
      end
    end
  end

  always_comb begin
    int age;
    o_probe_hit = 1'b0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      age = (slot >= int'(head_r)) ? slot - int'(head_r) : slot + DEPTH - int'(head_r);
      if (age < int'(count_r) && key_r[slot] == i_probe_key && flags_r[slot] != '0) begin
        o_probe_hit = 1'b1;
      end
    end
  end

  assign o_room = room_r;
  assign o_valid = count_r != '0;
  assign o_key = key_r[head_r];
  assign o_fields = fields_r[head_r];
  assign o_flags = flags_r[head_r];
  assign o_last = last_r[head_r];
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((1 << INDEX_W) >= DEPTH && DEPTH >= 2)
    else $fatal(1, "ero_rx_buf_merge_fifo: DEPTH %0d not supported", DEPTH);
  end

  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !push || pop || count_r != FULL);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL);

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_key
  ));
`endif

endmodule
