// Single-port harness
module tb_ram_1p_harness #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
    parameter int CYCLES = 1000,
    parameter string NAME = ""
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);

  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] reference[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_valid;
  bit preloaded;
  int preload_index;
  int traffic_cycles;
  int reads;
  int writes;
  int hold_checks;
  int choice;

  bsk_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Draw a random word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (bit_index % 32 == 0) begin
        chunk = $urandom;
      end
      word[bit_index] = chunk[bit_index%32];
    end
    return word;
  endfunction

  // Check and drive the port every cycle
  initial begin
    en <= 1'b0;
    we <= 1'b0;
    addr <= '0;
    wdata <= '0;
    done <= 1'b0;
    expected = '0;
    expected_valid = 1'b0;
    preloaded = 1'b0;
    preload_index = 0;
    traffic_cycles = 0;
    reads = 0;
    writes = 0;
    hold_checks = 0;
    wait (rst_n === 1'b1);

    forever begin
      @(posedge clk);

      // Check the read port
      if (expected_valid) begin
        if (rdata !== expected) begin
          $fatal(1, "%s: read data %h, expected %h", NAME, rdata, expected);
        end
        if (!(en && !we)) begin
          hold_checks++;
        end
      end

      // Apply this edge to the reference
      if (en && !we) begin
        expected = reference[addr];
        expected_valid = 1'b1;
        reads++;
      end
      if (en && we) begin
        reference[addr] = wdata;
        writes++;
      end

      // Drive the next cycle
      if (!preloaded) begin
        en <= 1'b1;
        we <= 1'b1;
        addr <= ADDR_WIDTH'(preload_index);
        wdata <= random_word();
        preload_index++;
        preloaded = (preload_index == DEPTH);
      end else if (traffic_cycles < CYCLES) begin
        choice = $urandom_range(99);
        en <= (choice < 70);
        we <= (choice < 35);
        if ($urandom_range(3) != 0) begin
          addr <= ADDR_WIDTH'($urandom_range(DEPTH - 1));
        end
        wdata <= random_word();
        traffic_cycles++;
      end else begin
        en <= 1'b0;
        if (!done) begin
          $display("%s: %0d reads, %0d writes, %0d hold checks", NAME, reads, writes, hold_checks);
        end
        done <= 1'b1;
      end
    end
  end

endmodule
