// Read-word hold behind RAM macros that drive their data for one cycle only.
module ero_ram_hold #(
    parameter int WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_read,
    input  logic [WIDTH-1:0] i_rdata,
    output logic [WIDTH-1:0] o_rdata
);

  // The select is held low in reset, so a word read in reset is not captured and must not be
  // taken by its reader.
  logic             read_valid_r;
  logic [WIDTH-1:0] held_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      held_rdata_r <= i_rdata;
    end
  end

  assign o_rdata = read_valid_r ? i_rdata : held_rdata_r;

endmodule
