// Random reads and writes on one RAM wrapper, checked against an array.
module tb_ero_ram_checker #(
    parameter  int DEPTH      = 16,
    parameter  int WIDTH      = 8,
    parameter  bit TWO_PORT   = 1'b0,
    parameter  int CYCLES     = 10000,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors,
    output int   o_checked_reads,
    output int   o_held_checks,
    output int   o_collisions
);

  logic                  read_enable;
  logic                  write_enable;
  logic [ADDR_WIDTH-1:0] read_addr;
  logic [ADDR_WIDTH-1:0] write_addr;
  logic [     WIDTH-1:0] write_data;
  logic [     WIDTH-1:0] read_data;

  // DUT
  if (TWO_PORT) begin : g_1r1w
    ero_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (read_enable),
        .i_raddr(read_addr),
        .o_rdata(read_data),
        .i_we   (write_enable),
        .i_waddr(write_addr),
        .i_wdata(write_data)
    );
  end else begin : g_sp
    // The single port reads on every enabled cycle, writes included.
    ero_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (read_enable),
        .i_we   (write_enable),
        .i_addr (read_addr),
        .i_wdata(write_data),
        .o_rdata(read_data)
    );
  end

  // MODEL
  localparam int MAX_ERRORS = 20;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit read_before;
  bit quiet;
  logic [ADDR_WIDTH-1:0] held_addr;
  longint cycle;

  // Draw most addresses from a few hot words so reads meet recent writes.
  function automatic logic [ADDR_WIDTH-1:0] draw_addr();
    if ($urandom_range(3) == 0) begin
      return ADDR_WIDTH'($urandom_range(DEPTH - 1));
    end
    return ADDR_WIDTH'($urandom_range(DEPTH < 4 ? DEPTH - 1 : 3));
  endfunction

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    o_checked_reads = 0;
    o_held_checks = 0;
    o_collisions = 0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_addr = '0;
    write_addr = '0;
    write_data = '0;
    expected = '0;
    expected_known = 1'b0;
    read_before = 1'b0;
    held_addr = '0;
    cycle = 0;
    wait (i_rst_n === 1'b1);

    while (cycle < longint'(CYCLES)) begin
      @(negedge i_clk);
      cycle++;

      // CHECK READ DATA
      if (expected_known) begin
        o_checked_reads++;
        if (!read_before) begin
          o_held_checks++;
        end
        if (read_data !== expected) begin
          o_errors++;
          $display("ERROR %m cycle %0d: read %h expected %h", cycle, read_data, expected);
          if (o_errors >= MAX_ERRORS) begin
            $display("FAIL %m: stopped after %0d errors", o_errors);
            $fatal(1, "too many errors");
          end
        end
      end

      // DRIVE
      // Quiet stretches hold the last word for several cycles, while writes may hit its address.
      quiet = (cycle / 32) % 4 == 3;
      read_enable = quiet ? $urandom_range(7) == 0 : $urandom_range(3) != 0;
      write_enable = $urandom_range(1) == 0;
      read_addr = draw_addr();
      write_addr = ($urandom_range(3) == 0) ? read_addr : draw_addr();
      if (quiet && $urandom_range(1) == 0) begin
        write_addr = held_addr;
      end
      write_data = WIDTH'({$urandom, $urandom});
      if (!TWO_PORT) begin
        write_enable = write_enable && read_enable;
        write_addr   = read_addr;
      end

      // PREDICT
      // Both wrappers return the word as it was before a write in the same cycle.
      read_before = read_enable;
      if (read_enable) begin
        held_addr = read_addr;
        expected = model[read_addr];
        expected_known = written[read_addr];
        if (write_enable && write_addr == read_addr && written[read_addr]) begin
          o_collisions++;
        end
      end
      if (write_enable) begin
        model[write_addr]   = write_data;
        written[write_addr] = 1'b1;
      end
    end
    o_done = 1'b1;
  end

endmodule
