// Unit testbench of the RAM wrappers.
module tb_ero_ram;

  // The larger ones are tiled from several macros when ERO_ASAP7_MACROS is defined.
  localparam int CONFIGS = 14;
  localparam int DEPTHS[CONFIGS] = '{
      16,
      100,
      1024,
      3000,
      256,
      4096,
      256,
      32,
      100,
      512,
      200,
      96,
      64,
      32
  };
  localparam int WIDTHS[CONFIGS] = '{8, 13, 64, 40, 300, 39, 512, 46, 7, 64, 70, 46, 92, 138};
  localparam bit TWO_PORTS[CONFIGS] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1};
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 100000;

`ifdef ERO_ASAP7_MACROS
  localparam string MODELS = "ASAP7 macros";
`else
  localparam string MODELS = "behavioral";
`endif

  logic clk;
  logic rst_n;
  longint cycle;
  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];
  int checked_reads[CONFIGS];
  int held_checks[CONFIGS];
  int collisions[CONFIGS];

  // CHECKERS
  for (genvar index = 0; index < CONFIGS; index++) begin : g_config
    tb_ero_ram_checker #(
        .DEPTH   (DEPTHS[index]),
        .WIDTH   (WIDTHS[index]),
        .TWO_PORT(TWO_PORTS[index]),
        .CYCLES  (CYCLES)
    ) u_checker (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .o_done         (done[index]),
        .o_errors       (errors[index]),
        .o_checked_reads(checked_reads[index]),
        .o_held_checks  (held_checks[index]),
        .o_collisions   (collisions[index])
    );
  end

  tb_ero_clock_reset #(
      .NAME           ("tb_ero_ram"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .RESET_WINDOW   (CYCLES),
      .MID_RESETS     (0)
  ) u_clock_reset (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_cycle(cycle)
  );

  // RESULT
  initial begin
    int total_errors;
    int total_reads;
    int total_held;
    int total_collisions;
    int seed;
    wait (&done);
    total_errors = 0;
    total_reads = 0;
    total_held = 0;
    total_collisions = 0;
    for (int index = 0; index < CONFIGS; index++) begin
      total_errors += errors[index];
      total_reads += checked_reads[index];
      total_held += held_checks[index];
      total_collisions += collisions[index];
      if (checked_reads[index] < CYCLES / 4 || held_checks[index] < CYCLES / 8 ||
          collisions[index] == 0) begin
        $display("ERROR configuration %0d checked %0d reads, %0d held words and %0d collisions",
                 index, checked_reads[index], held_checks[index], collisions[index]);
        total_errors++;
      end
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 0;
    end
    if (total_errors != 0) begin
      $display("FAIL tb_ero_ram: %0d errors, seed %0d", total_errors, seed);
      $fatal(1, "failed");
    end
    $display(
        "PASS tb_ero_ram: %0d RAMs (%s), %0d reads checked (%0d on held words), %0d same-address collisions, seed %0d",
        CONFIGS, MODELS, total_reads, total_held, total_collisions, seed);
    $finish;
  end

endmodule
