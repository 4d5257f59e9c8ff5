// Exception queue of raw records for firmware.
module ero_ctl_exq
  import ero_pkg::*;
#(
    parameter int SLOTS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Record fragments from place, whole beats but for the record's last
    input  logic                 i_valid,
    output logic                 o_ready,
    input  logic [CONN_ID_W-1:0] i_conn,
    input  logic [   BEAT_W-1:0] i_data,
    input  logic [ NBYTES_W-1:0] i_nbytes,
    input  logic                 i_first,
    input  logic                 i_last,

    // Fence marks. A marked connection's open record is dropped at its mark, and its beats are
    // taken and discarded until it is enabled again.
    input logic                 i_drop_valid,
    input logic [CONN_ID_W-1:0] i_drop_conn,
    input logic                 i_discard,     // the connection of the offered beat is marked

    // Head record for firmware
    output logic                 o_head_valid,
    output logic [CONN_ID_W-1:0] o_head_conn,
    output logic [          8:0] o_head_len,
    output logic [          4:0] o_count,
    input  logic                 i_pop,
    input  logic                 i_read,
    input  logic [          5:0] i_read_word,
    output logic [         31:0] o_read_data
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SLOT_BEATS = RAW_MAX / BEAT_BYTES;
  localparam int BEAT_IDX_W = $clog2(SLOT_BEATS);

  // SLOT TABLE
  // A record takes the lowest free slot at its first fragment and keeps it until firmware pops it.
  // Later fragments find their slot by connection; a connection has at most one open record.
  logic [SLOTS-1:0] open_r;
  logic [SLOTS-1:0] done_r;
  logic [CONN_ID_W-1:0] slot_conn_r[SLOTS];
  logic [BEAT_IDX_W-1:0] slot_beat_r[SLOTS];
  logic [8:0] slot_len_r[SLOTS];

  logic [SLOTS-1:0] free_slots;
  logic [SLOTS-1:0] match_slots;
  logic [SLOTS-1:0] drop_slots;
  logic free_found;
  logic [SLOT_W-1:0] free_slot;
  logic match_found;
  logic [SLOT_W-1:0] match_slot;
  logic [SLOT_W-1:0] target_slot;
  logic [SLOTS-1:0] free_first;
  logic [SLOTS-1:0] target_slots;
  logic take;
  logic keep;
  logic init_seen_r;
  logic done_ready;

  assign free_slots = ~(open_r | done_r);

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      match_slots[slot] = open_r[slot] && slot_conn_r[slot] == i_conn;
      drop_slots[slot]  = i_drop_valid && open_r[slot] && slot_conn_r[slot] == i_drop_conn;
    end
    free_found  = 1'b0;
    free_slot   = '0;
    match_found = 1'b0;
    match_slot  = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (free_slots[slot]) begin
        free_found = 1'b1;
        free_slot  = SLOT_W'(slot);
      end
      if (match_slots[slot]) begin
        match_found = 1'b1;
        match_slot  = SLOT_W'(slot);
      end
    end
  end

  assign target_slot = i_first ? free_slot : match_slot;

  // The slot registers are written through one-hot selects, so the address compare does not
  // pass the index encoders and the 16-way read of the length on its way to the adder.
  assign free_first = free_slots & (~free_slots + 1'b1);
  assign target_slots = i_first ? free_first : match_slots;

  assign o_ready = init_seen_r &&
      (i_discard || (done_ready && (i_first ? free_found : match_found)));
  assign take = i_valid && o_ready && !i_discard;
  assign keep = i_valid && !i_discard;

  // COMPLETED RECORDS IN ORDER
  logic head_valid;
  logic [SLOT_W-1:0] head_slot;
  logic [$clog2(SLOTS+1)-1:0] done_count;
  logic head_pop;

  assign head_pop = i_pop && head_valid;

  ero_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take && i_last),
      .o_ready(done_ready),
      .i_data (target_slot),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head_slot),
      .o_count(done_count),
      .o_empty(),
      .o_full ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_seen_r <= 1'b0;
      open_r <= '0;
      done_r <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_conn_r[slot] <= '0;
        slot_beat_r[slot] <= '0;
        slot_len_r[slot]  <= '0;
      end
    end else begin
      init_seen_r <= 1'b1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (drop_slots[slot]) begin
          open_r[slot] <= 1'b0;
        end
        if (take && target_slots[slot]) begin
          slot_conn_r[slot] <= i_conn;
          slot_beat_r[slot] <= i_first ? BEAT_IDX_W'(1) : slot_beat_r[slot] + 1'b1;
          slot_len_r[slot] <= (i_first ? 9'd0 : slot_len_r[slot]) + 9'(i_nbytes);
          open_r[slot] <= !i_last;
          done_r[slot] <= i_last;
        end
      end
      if (head_pop) begin
        done_r[head_slot] <= 1'b0;
      end
    end
  end

  // RECORD STORE
  logic [BEAT_IDX_W-1:0] write_beat;
  logic [BEAT_W-1:0] read_beat;
  logic [3:0] word_r;
  logic head_seen_r;
  logic word_in_record_r;

  assign write_beat = i_first ? '0 : slot_beat_r[target_slot];

  ero_ram_1r1w #(
      .DEPTH(SLOTS * SLOT_BEATS),
      .WIDTH(BEAT_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_read && head_valid),
      .i_raddr({head_slot, i_read_word[5:4]}),
      .o_rdata(read_beat),
      .i_we   (take),
      .i_waddr({target_slot, write_beat}),
      .i_wdata(i_data)
  );

  // Words past the record's length read as zero, so a word never shows an older record's bytes.
  // The store is read only with a head, because the slot FIFO's output is undefined while empty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
      head_seen_r <= 1'b0;
      word_in_record_r <= 1'b0;
    end else if (i_read) begin
      word_r <= i_read_word[3:0];
      head_seen_r <= head_valid;
      word_in_record_r <= {1'b0, i_read_word, 2'b00} < slot_len_r[head_slot];
    end
  end

  assign o_read_data = (head_seen_r && word_in_record_r) ? read_beat[32*word_r+:32] : '0;
  assign o_head_valid = head_valid;
  assign o_head_conn = slot_conn_r[head_slot];
  assign o_head_len = slot_len_r[head_slot];
  assign o_count = done_count;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fragment_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep && !i_first |-> match_found);

  a_one_open_per_conn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match_slots));

  a_whole_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !i_last |-> i_nbytes == NBYTES_W'(BEAT_BYTES));

  a_record_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !i_first |-> slot_beat_r[target_slot] != '0);

  a_dropped_conn_discarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop_valid && i_valid && i_conn == i_drop_conn |-> i_discard);

  a_drop_never_meets_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (drop_slots & target_slots) == '0);

  a_first_is_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep && i_first |-> !(|match_slots));
`endif

endmodule
