// Single-port RAM wrapper.
module ero_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  // Read-first: a write returns the old word at i_addr, and o_rdata holds until the next i_en.

  // Arrays over 4,096 bits must be macros on ASAP7, smaller ones stay flops.
`ifdef ERO_ASAP7_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;

  // MACRO CHOICE
  // The macro that gives the least area for the whole array, counting a 2 um halo on every side
  // and 100 um2 for each macro's pin access and power straps, so fewer and larger macros win ties.
  localparam int CANDIDATES = 8;
  localparam int MACRO_DEPTHS[CANDIDATES] = '{256, 256, 256, 256, 128, 2048, 64, 512};
  localparam int MACRO_WIDTHS[CANDIDATES] = '{256, 128, 64, 32, 64, 39, 256, 8};
  localparam int MACRO_COSTS[CANDIDATES] = '{3378, 1923, 1053, 669, 630, 4251, 1992, 476};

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

    logic [FULL_WIDTH-1:0] full_addr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [ROW_WIDTH-1:0] read_row_r;
    logic [ROWS-1:0] row_enable;
    logic [COLUMNS*MACRO_WIDTH-1:0] padded_wdata;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_rdata[ROWS];
    logic [COLUMNS*MACRO_WIDTH-1:0] rdata;

    always_comb begin
      full_addr = '0;
      full_addr[ADDR_WIDTH-1:0] = i_addr;
      padded_wdata = '0;
      padded_wdata[WIDTH-1:0] = i_wdata;
    end

    assign macro_addr = full_addr[MACRO_ADDR_WIDTH-1:0];
    assign row = full_addr[FULL_WIDTH-1:MACRO_ADDR_WIDTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        read_row_r <= row;
      end
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      assign row_enable[row_index] = i_en && row == ROW_WIDTH'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (i_clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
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
        .i_read (i_en),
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
      if (i_en) begin
        if (i_we) begin
          memory[i_addr] <= i_wdata;
        end
        rdata_r <= memory[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [ADDR_WIDTH:0] ADDR_LIMIT = (ADDR_WIDTH + 1)'(DEPTH);

  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1)
    else $fatal(1, "ero_ram_sp: DEPTH %0d WIDTH %0d not supported", DEPTH, WIDTH);
  end

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> {1'b0, i_addr} < ADDR_LIMIT);
`endif

endmodule
