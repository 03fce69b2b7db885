// RAM wrapper testbench

module tb_bsk_ram;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int PROGRESS_CYCLES = 5000;
  localparam int HARNESSES = 8;

  logic clk;
  logic rst_n;
  logic [HARNESSES-1:0] done;
  int cycle;

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Single-port shapes
  tb_ram_1p_harness #(
      .DEPTH (256),
      .WIDTH (64),
      .CYCLES(CYCLES),
      .NAME  ("1p 256x64")
  ) u_1p_256x64 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_ram_1p_harness #(
      .DEPTH (512),
      .WIDTH (64),
      .CYCLES(CYCLES),
      .NAME  ("1p 512x64")
  ) u_1p_512x64 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_ram_1p_harness #(
      .DEPTH (64),
      .WIDTH (16),
      .CYCLES(CYCLES),
      .NAME  ("1p 64x16")
  ) u_1p_64x16 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  // One-read one-write shapes
  tb_ram_1r1w_harness #(
      .DEPTH (64),
      .WIDTH (36),
      .CYCLES(CYCLES),
      .NAME  ("1r1w 64x36")
  ) u_1r1w_64x36 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  tb_ram_1r1w_harness #(
      .DEPTH (64),
      .WIDTH (64),
      .CYCLES(CYCLES),
      .NAME  ("1r1w 64x64")
  ) u_1r1w_64x64 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[4])
  );

  tb_ram_1r1w_harness #(
      .DEPTH (128),
      .WIDTH (200),
      .CYCLES(CYCLES),
      .NAME  ("1r1w 128x200")
  ) u_1r1w_128x200 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[5])
  );

  tb_ram_1r1w_harness #(
      .DEPTH (256),
      .WIDTH (96),
      .CYCLES(CYCLES),
      .NAME  ("1r1w 256x96")
  ) u_1r1w_256x96 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[6])
  );

  tb_ram_1r1w_harness #(
      .DEPTH (32),
      .WIDTH (32),
      .CYCLES(CYCLES),
      .NAME  ("1r1w 32x32")
  ) u_1r1w_32x32 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[7])
  );

  // Report progress and finish
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle % PROGRESS_CYCLES == 0) begin
        $display("cycle %0d: %0d of %0d shapes done", cycle, $countones(done), HARNESSES);
      end
      if (&done) begin
        $display("all %0d shapes matched the reference after %0d cycles", HARNESSES, cycle);
        $display("TEST PASSED");
        $finish;
      end
      if (cycle >= WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles, done mask %b", cycle, done);
      end
    end
  end

endmodule
