// CRC32C of up to three regions per slice, with a running state per connection.
module ero_crc
  import ero_pkg::*;
#(
    parameter  int unsigned CONNS  = 1024,
    parameter  int unsigned SIDE_W = 1,
    localparam int unsigned CRC_W  = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic        [   CONN_ID_W-1:0] i_conn,
    input  logic        [      BEAT_W-1:0] i_data,
    input  crc_region_t                    i_region  [SLICE_REGIONS],
    input  crc_check_t                     i_check   [ SLICE_CHECKS],
    input  logic        [      SIDE_W-1:0] i_side,
    output logic                           o_valid,
    output logic        [   CONN_ID_W-1:0] o_conn,
    output logic        [      BEAT_W-1:0] o_data,
    output crc_region_t                    o_region  [SLICE_REGIONS],
    output crc_check_t                     o_check   [ SLICE_CHECKS],
    output logic        [      SIDE_W-1:0] o_side,
    output logic        [SLICE_CHECKS-1:0] o_check_ok,
    output logic        [       CRC_W-1:0] o_crc     [SLICE_REGIONS]
);

  localparam int unsigned TABLE_ADDR_W = $clog2(CONNS);
  localparam int unsigned PRODUCT_W = 2 * CRC_W - 1;
  localparam logic [CRC_W-1:0] POLY = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] ONE = 32'h8000_0000;  // x^0 in a reflected register

  typedef logic [CRC_W-1:0] column_t;
  typedef column_t [PRODUCT_W-1:0] reduce_table_t;
  typedef column_t [BEAT_BYTES-1:0] power_table_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0]            conn;
    logic [BEAT_W-1:0]               data;
    crc_region_t [SLICE_REGIONS-1:0] region;
    crc_check_t [SLICE_CHECKS-1:0]   check;
    logic [SIDE_W-1:0]               side;
  } carry_t;

  // GF(2) PRODUCT MOD P
  function automatic column_t times_x(column_t value);
    return value[0] ? (value >> 1) ^ POLY : value >> 1;
  endfunction

  // Entry k is x^(62-k) mod P, the weight of bit k of a carry-less product
  function automatic reduce_table_t reduce_terms();
    reduce_table_t table_value;
    table_value[PRODUCT_W-1] = ONE;
    for (int k = PRODUCT_W - 2; k >= 0; k--) begin
      table_value[k] = times_x(table_value[k+1]);
    end
    return table_value;
  endfunction

  // Entry n is x^(8*(n+1)) mod P, which advances a state over a region of n+1 bytes
  function automatic power_table_t length_powers();
    power_table_t table_value;
    column_t value = ONE;
    for (int unsigned n = 0; n < BEAT_BYTES; n++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        value = times_x(value);
      end
      table_value[n] = value;
    end
    return table_value;
  endfunction

  localparam reduce_table_t REDUCE = reduce_terms();
  localparam power_table_t POWER = length_powers();

  function automatic column_t multiply(column_t a, column_t b);
    logic [PRODUCT_W-1:0] wide = '0;
    column_t result = '0;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      wide[i+:CRC_W] ^= b & {CRC_W{a[i]}};
    end
    for (int unsigned k = 0; k < PRODUCT_W; k++) begin
      result ^= REDUCE[k] & {CRC_W{wide[k]}};
    end
    return result;
  endfunction

  carry_t carry_in;
  carry_t carry_s1;
  carry_t carry_s2;
  carry_t carry_s3;
  carry_t carry_s4;
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;

  column_t term[SLICE_REGIONS];
  logic [LANE_W-1:0] span0;  // length minus one
  column_t power0;
  logic [SLICE_REGIONS-1:0] checked;
  logic table_keep;
  logic table_product;
  column_t table_term;
  logic [SLICE_CHECKS-1:0] check_state;
  logic [SLICE_CHECKS-1:0] check_product;
  column_t check_target[SLICE_CHECKS];

  logic forward_s3;
  logic table_keep_s3;
  logic table_product_s3;
  column_t table_term_s3;
  column_t power0_s3;
  logic [SLICE_CHECKS-1:0] check_state_s3;
  logic [SLICE_CHECKS-1:0] check_product_s3;
  column_t check_target_s3[SLICE_CHECKS];
  column_t final_s3[SLICE_REGIONS];

  column_t table_rdata;
  column_t table_forward;
  column_t state_in;
  column_t product;
  column_t table_next;
  logic [SLICE_CHECKS-1:0] check_ok;
  logic [SLICE_CHECKS-1:0] check_ok_s4;
  column_t crc_s4[SLICE_REGIONS];

  // SLICE PIPELINE
  always_comb begin
    carry_in.conn = i_conn;
    carry_in.data = i_data;
    carry_in.side = i_side;
    for (int unsigned r = 0; r < SLICE_REGIONS; r++) begin
      carry_in.region[r] = i_region[r];
    end
    for (int unsigned c = 0; c < SLICE_CHECKS; c++) begin
      carry_in.check[c] = i_check[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= i_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge i_clk) begin
    carry_s1 <= carry_in;
    carry_s2 <= carry_s1;
    carry_s3 <= carry_s2;
    carry_s4 <= carry_s3;
  end

  // STAGES 1 TO 3: REGION TERMS
  for (genvar r = 0; r < SLICE_REGIONS; r++) begin : g_region
    ero_crc_region u_region (
        .i_clk   (i_clk),
        .i_data  (i_data),
        .i_region(i_region[r]),
        .o_term  (term[r])
    );
  end

  // STAGE 3: TABLE ENTRY AND CHECK OPERANDS
  // At the end of a slice the entry holds the running CRC of the last region when it is open,
  // else the final CRC of the last closed region that has no check in the slice, else its old
  // value. Only the last region may be open, so the last candidate in byte order wins. A region 0
  // term still lacks the product of the incoming state with its length power, added in stage 4.
  always_comb begin
    // Only region 0 continues a stored state. The power stays zero for a seeded region, which
    // clears the product in stage 4.
    span0  = carry_s2.region[0].hi - carry_s2.region[0].lo;
    power0 = '0;
    if (carry_s2.region[0].valid && !carry_s2.region[0].seed) begin
      power0 = POWER[span0];
    end

    for (int unsigned r = 0; r < SLICE_REGIONS; r++) begin
      checked[r] = 1'b0;
      for (int unsigned c = 0; c < SLICE_CHECKS; c++) begin
        if (carry_s2.check[c].valid && carry_s2.check[c].src == crc_src_e'(r)) begin
          checked[r] = 1'b1;
        end
      end
    end

    table_keep = 1'b1;
    table_product = 1'b0;
    table_term = '0;
    for (int unsigned r = 0; r < SLICE_REGIONS; r++) begin
      if (carry_s2.region[r].valid && (!carry_s2.region[r].close || !checked[r])) begin
        table_keep = 1'b0;
        table_product = r == 0;
        table_term = carry_s2.region[r].close ? ~term[r] : term[r];
      end
    end

    // A check passes when (state & use state) ^ (product & use product) ^ target is zero.
    for (int unsigned c = 0; c < SLICE_CHECKS; c++) begin
      check_state[c]   = carry_s2.check[c].src == CRC_SRC_HELD;
      check_product[c] = carry_s2.check[c].src == CRC_SRC_R0;
      case (carry_s2.check[c].src)
        CRC_SRC_R0: check_target[c] = carry_s2.check[c].digest ^ ~term[0];
        CRC_SRC_R1: check_target[c] = carry_s2.check[c].digest ^ ~term[1];
        CRC_SRC_R2: check_target[c] = carry_s2.check[c].digest ^ ~term[2];
        default: check_target[c] = carry_s2.check[c].digest;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_s3 <= 1'b0;
    end else begin
      forward_s3 <= valid_s2 && valid_s3 && carry_s2.conn == carry_s3.conn;
    end
  end

  always_ff @(posedge i_clk) begin
    table_keep_s3 <= table_keep;
    table_product_s3 <= table_product;
    table_term_s3 <= table_term;
    power0_s3 <= power0;
    check_state_s3 <= check_state;
    check_product_s3 <= check_product;
    check_target_s3 <= check_target;
    for (int unsigned r = 0; r < SLICE_REGIONS; r++) begin
      final_s3[r] <= ~term[r];
    end
  end

  // STATE TABLE
  // The entries are not initialised after reset. Ingress seeds every region before a later slice
  // continues it or checks its held value, so no init sweep is needed.
  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH(CRC_W)
  ) u_table (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (valid_s2),
      .i_raddr(carry_s2.conn[TABLE_ADDR_W-1:0]),
      .o_rdata(table_rdata),
      .i_we   (valid_s3 && !table_keep_s3),
      .i_waddr(carry_s3.conn[TABLE_ADDR_W-1:0]),
      .i_wdata(table_next)
  );

  // STAGE 4: COMBINE WITH STATE
  // The table write of the slice ahead lands in the same cycle as this slice's read, so a slice
  // that directly follows one of its own connection takes the state from the forward register.
  always_comb begin
    state_in = forward_s3 ? table_forward : table_rdata;
    product = multiply(state_in, power0_s3);

    table_next = (product & {CRC_W{table_product_s3}}) ^ (state_in & {CRC_W{table_keep_s3}}) ^
        table_term_s3;

    for (int unsigned c = 0; c < SLICE_CHECKS; c++) begin
      check_ok[c] = ((state_in & {CRC_W{check_state_s3[c]}}) ^
                     (product & {CRC_W{check_product_s3[c]}}) ^ check_target_s3[c]) == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    table_forward <= table_next;
    check_ok_s4 <= check_ok;
    crc_s4[0] <= product ^ final_s3[0];
    for (int unsigned r = 1; r < SLICE_REGIONS; r++) begin
      crc_s4[r] <= final_s3[r];
    end
  end

  // OUTPUTS
  assign o_valid = valid_s4;
  assign o_conn = carry_s4.conn;
  assign o_data = carry_s4.data;
  assign o_side = carry_s4.side;
  assign o_check_ok = check_ok_s4;

  always_comb begin
    for (int unsigned r = 0; r < SLICE_REGIONS; r++) begin
      o_region[r] = carry_s4.region[r];
      o_crc[r] = crc_s4[r];
    end
    for (int unsigned c = 0; c < SLICE_CHECKS; c++) begin
      o_check[c] = carry_s4.check[c];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic taken;
  logic regions_ordered;
  logic regions_seeded;
  logic regions_closed;
  logic checks_closed;
  logic state_used_s3;

  // Disable iff looks at the current reset, so the antecedents also need the sampled one
  assign taken = i_valid && i_rst_n;

  always_comb begin
    regions_ordered = 1'b1;
    regions_seeded  = 1'b1;
    regions_closed  = 1'b1;
    checks_closed   = 1'b1;
    for (int unsigned r = 0; r < SLICE_REGIONS; r++) begin
      if (i_region[r].valid) begin
        if (i_region[r].lo > i_region[r].hi) begin
          regions_ordered = 1'b0;
        end
        if (r != 0 && !i_region[r].seed) begin
          regions_seeded = 1'b0;
        end
        for (int unsigned later = r + 1; later < SLICE_REGIONS; later++) begin
          if (i_region[later].valid) begin
            if (i_region[r].hi >= i_region[later].lo) begin
              regions_ordered = 1'b0;
            end
            if (!i_region[r].close) begin
              regions_closed = 1'b0;
            end
          end
        end
      end
    end
    for (int unsigned c = 0; c < SLICE_CHECKS; c++) begin
      if (i_check[c].valid && i_check[c].src != CRC_SRC_HELD) begin
        if (!i_region[i_check[c].src].valid || !i_region[i_check[c].src].close) begin
          checks_closed = 1'b0;
        end
      end
    end

    state_used_s3 = carry_s3.region[0].valid && !carry_s3.region[0].seed;
    for (int unsigned c = 0; c < SLICE_CHECKS; c++) begin
      if (carry_s3.check[c].valid && check_state_s3[c]) begin
        state_used_s3 = 1'b1;
      end
    end
  end

  initial begin
    assert (CONNS >= 2 && CONNS <= (1 << CONN_ID_W))
    else $fatal(1, "ero_crc: CONNS %0d not supported", CONNS);
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken |-> int'(i_conn) < CONNS);

  a_regions_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken |-> regions_ordered);

  a_only_region0_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken |-> regions_seeded);

  a_only_last_region_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken |-> regions_closed);

  a_check_names_closed_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken |-> checks_closed);

  a_four_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken |-> ##4 o_valid);

  a_no_spurious_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(taken, 4));

  a_forward_same_connection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      forward_s3 |-> valid_s3 && valid_s4 && carry_s3.conn == carry_s4.conn);

  a_write_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid_s3 |-> !u_table.i_we);

  // A continued region or a held check of a connection that was never seeded reads X
  a_state_seeded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_s3 && state_used_s3 |-> !$isunknown(
      state_in
  ));
`endif

endmodule
