// Per-connection header and data digest error counters.
module ero_ctl_count #(
    parameter  int CONNS  = 1024,
    localparam int CONN_W = $clog2(CONNS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Digest errors, at most one a cycle
    input logic              i_event_valid,
    input logic [CONN_W-1:0] i_event_conn,
    input logic              i_event_data,   // data digest, else header digest

    // Clear on enable
    input logic              i_clear_valid,
    input logic [CONN_W-1:0] i_clear_conn,

    // Register read, answered two cycles after it is taken
    input  logic              i_read_valid,
    output logic              o_read_ready,
    input  logic [CONN_W-1:0] i_read_conn,
    output logic              o_read_done,
    output logic [      31:0] o_read_data
);

  localparam int WORD_W = 32;
  localparam int FIELD_W = 16;

  // A word is kept as zero in a flag until its first increment, so reset and an enable need no
  // write port. The RAM is never swept, and its contents matter only once the flag is clear.
  logic [CONNS-1:0] zero_r;

  // STAGE A: READ
  // An increment reads its word here and writes it back in stage B. A register read takes the
  // read port only in a cycle without an increment.
  logic event_valid_r;
  logic [CONN_W-1:0] event_conn_r;
  logic event_data_r;
  logic read_take;
  logic ram_read;
  logic [CONN_W-1:0] ram_read_conn;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= i_event_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    event_conn_r <= i_event_conn;
    event_data_r <= i_event_data;
  end

  assign o_read_ready = !event_valid_r;
  assign read_take = i_read_valid && !event_valid_r;
  assign ram_read = event_valid_r || read_take;
  assign ram_read_conn = event_valid_r ? event_conn_r : i_read_conn;

  // STAGE B: MODIFY AND WRITE
  logic bump_r;  // an increment
  logic report_r;  // a register read
  logic [CONN_W-1:0] stage_conn_r;
  logic stage_data_r;
  logic stage_zero_r;  // the word was zero when read
  logic stage_forward_r;  // the word was written in the read cycle
  logic [WORD_W-1:0] forward_word_r;
  logic [WORD_W-1:0] ram_rdata;
  logic [WORD_W-1:0] current;
  logic [WORD_W-1:0] bumped;
  logic ram_write;
  logic [CONN_W-1:0] ram_write_conn;
  logic [WORD_W-1:0] ram_write_word;

  // The word as it stands after the read cycle. A clear in that cycle wins over a write in it.
  always_comb begin
    current = ram_rdata;
    if (stage_zero_r) begin
      current = '0;
    end
    if (stage_forward_r) begin
      current = forward_word_r;
    end
  end

  // Each field saturates at 65,535.
  always_comb begin
    bumped = current;
    if (stage_data_r) begin
      if (current[WORD_W-1:FIELD_W] != '1) begin
        bumped[WORD_W-1:FIELD_W] = current[WORD_W-1:FIELD_W] + 1'b1;
      end
    end else if (current[FIELD_W-1:0] != '1) begin
      bumped[FIELD_W-1:0] = current[FIELD_W-1:0] + 1'b1;
    end
  end

  assign ram_write = bump_r;
  assign ram_write_conn = stage_conn_r;
  assign ram_write_word = bumped;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (ram_read),
      .i_raddr(ram_read_conn),
      .o_rdata(ram_rdata),
      .i_we   (ram_write),
      .i_waddr(ram_write_conn),
      .i_wdata(ram_write_word)
  );

  logic clear_hits_read;
  logic write_hits_read;

  assign clear_hits_read = i_clear_valid && i_clear_conn == ram_read_conn;
  assign write_hits_read = ram_write && ram_write_conn == ram_read_conn;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bump_r   <= 1'b0;
      report_r <= 1'b0;
    end else begin
      bump_r   <= event_valid_r;
      report_r <= read_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_read) begin
      stage_conn_r <= ram_read_conn;
      stage_data_r <= event_data_r;
      stage_zero_r <= zero_r[ram_read_conn] || clear_hits_read;
      stage_forward_r <= write_hits_read && !clear_hits_read;
      forward_word_r <= ram_write_word;
    end
  end

  // ZERO FLAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_r <= '1;
    end else begin
      if (ram_write) begin
        zero_r[ram_write_conn] <= 1'b0;
      end
      if (i_clear_valid) begin
        zero_r[i_clear_conn] <= 1'b1;
      end
    end
  end

  assign o_read_done = report_r;
  assign o_read_data = current;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(event_valid_r && read_take));

  a_one_stage_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bump_r && report_r));

  a_header_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bump_r |-> bumped[FIELD_W-1:0] >= current[FIELD_W-1:0]);

  a_data_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bump_r |-> bumped[WORD_W-1:FIELD_W] >= current[WORD_W-1:FIELD_W]);

  a_one_field_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bump_r |-> bumped - current == '0 || bumped - current == 32'd1 ||
      bumped - current == 32'h0001_0000);
`endif

endmodule
