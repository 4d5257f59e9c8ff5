// One-read one-write RAM wrapper.
module ero_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_re,
    input  logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_waddr,
    input  logic [     WIDTH-1:0] i_wdata
);

  // A read of the address written in the same cycle returns the old word. o_rdata holds until the
  // next i_re.

  // Arrays over 4,096 bits must be macros on ASAP7, smaller ones stay flops.
`ifdef ERO_ASAP7_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;

  // MACRO CHOICE
  // The register file that gives the least area for the whole array, counting a 2 um halo on every
  // side and 100 um2 for each macro's pin access and power straps.
  localparam int CANDIDATES = 3;
  localparam int MACRO_DEPTHS[CANDIDATES] = '{128, 64, 32};
  localparam int MACRO_WIDTHS[CANDIDATES] = '{64, 64, 46};
  localparam int MACRO_COSTS[CANDIDATES] = '{565, 496, 310};

  function automatic int cheapest_macro();
    int best_cost;
    int cost;
    int best;
    best = 0;
    best_cost = 0;
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      cost = ((DEPTH + MACRO_DEPTHS[candidate] - 1) / MACRO_DEPTHS[candidate]) *
          ((WIDTH + MACRO_WIDTHS[candidate] - 1) / MACRO_WIDTHS[candidate]) *
          MACRO_COSTS[candidate];
      if (candidate == 0 || cost < best_cost) begin
        best = candidate;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int MACRO = cheapest_macro();

  if (USE_MACROS) begin : g_macros

    // MACRO TILING
    localparam int MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_WIDTH = ROW_WIDTH + MACRO_ADDR_WIDTH;

    logic [FULL_WIDTH-1:0] full_raddr;
    logic [FULL_WIDTH-1:0] full_waddr;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row_r;
    logic [COLUMNS*MACRO_WIDTH-1:0] padded_wdata;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_rdata[ROWS];
    logic [COLUMNS*MACRO_WIDTH-1:0] rdata;

    always_comb begin
      full_raddr = '0;
      full_raddr[ADDR_WIDTH-1:0] = i_raddr;
      full_waddr = '0;
      full_waddr[ADDR_WIDTH-1:0] = i_waddr;
      padded_wdata = '0;
      padded_wdata[WIDTH-1:0] = i_wdata;
    end

    assign read_row  = full_raddr[FULL_WIDTH-1:MACRO_ADDR_WIDTH];
    assign write_row = full_waddr[FULL_WIDTH-1:MACRO_ADDR_WIDTH];

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = i_re && read_row == ROW_WIDTH'(row_index);
      assign write_enable = i_we && write_row == ROW_WIDTH'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (full_raddr[MACRO_ADDR_WIDTH-1:0]),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (full_waddr[MACRO_ADDR_WIDTH-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (full_raddr[MACRO_ADDR_WIDTH-1:0]),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (full_waddr[MACRO_ADDR_WIDTH-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (full_raddr[MACRO_ADDR_WIDTH-1:0]),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (full_waddr[MACRO_ADDR_WIDTH-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // Read mux as an AND-OR over the rows, because the row register never passes ROWS - 1.
    always_comb begin
      rdata = '0;
      for (int row_index = 0; row_index < ROWS; row_index++) begin
        rdata |= row_rdata[row_index] & {(COLUMNS * MACRO_WIDTH) {read_row_r == ROW_WIDTH'(row_index)}};
      end
    end

    // READ HOLD
    ero_ram_hold #(
        .WIDTH(WIDTH)
    ) u_hold (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_read (i_re),
        .i_rdata(rdata[WIDTH-1:0]),
        .o_rdata(o_rdata)
    );

  end
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flops

    // Only the macro build's read hold is reset
    logic unused_reset;
    assign unused_reset = i_rst_n;

    logic [WIDTH-1:0] memory  [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        memory[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= memory[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [ADDR_WIDTH:0] ADDR_LIMIT = (ADDR_WIDTH + 1)'(DEPTH);

  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1)
    else $fatal(1, "ero_ram_1r1w: DEPTH %0d WIDTH %0d not supported", DEPTH, WIDTH);
  end

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> {1'b0, i_raddr} < ADDR_LIMIT);

  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> {1'b0, i_waddr} < ADDR_LIMIT);
`endif

endmodule
